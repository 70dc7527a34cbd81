// =============================================================================
// eu_rec_if.sv : block-record operations and responses
// =============================================================================

interface eu_rec_if;
  import eu_pkg::*;

  logic                  req_valid;
  logic                  req_ready;
  // Pulse in the cycle after eu_rec itself took a request of this client,
  // which behind eu_rec_arb can be long after the req_ready handshake
  logic                  req_taken;
  rec_op_e               req_op;
  logic [JOB_W-1:0]      req_id;
  logic [DIE_W-1:0]      req_die;
  logic [BLOCK_W-1:0]    req_block;
  eu_record_t            req_record;
  logic                  rsp_valid;
  logic [JOB_W-1:0]      rsp_id;
  rec_op_e               rsp_op;
  eu_record_t            rsp_record;
  logic                  rsp_err;

  modport client(output req_valid, req_op, req_id, req_die, req_block, req_record,
                 input req_ready, rsp_valid, rsp_id, rsp_op, rsp_record, rsp_err);
  // A firmware client ends a write only once the cache has it
  modport fw_client(output req_valid, req_op, req_id, req_die, req_block, req_record,
                    input req_ready, req_taken, rsp_valid, rsp_id, rsp_op, rsp_record, rsp_err);
  modport server(input req_valid, req_op, req_id, req_die, req_block, req_record,
                 output req_ready, req_taken, rsp_valid, rsp_id, rsp_op, rsp_record, rsp_err);
endinterface
