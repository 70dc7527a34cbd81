// =============================================================================
// eu_regs_rec.sv : record table registers and firmware record commands
// =============================================================================

module eu_regs_rec
  import eu_pkg::*;
  import eu_regs_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  eu_regs_bus_t                     bus,
    output logic                             hit,
    output logic            [APB_DATA_W-1:0] rdata,
    output eu_rec_cfg_t                      rec_cfg,
    input  logic                             error_valid,
    input  logic                             error_write_in,
    input  logic            [     DIE_W-1:0] error_die_in,
    input  logic            [   BLOCK_W-1:0] error_block_in,
    output logic                             done,
           eu_rec_if.fw_client               fw_rec
);

  localparam int BASE_HI_W = AXI_ADDR_W - BASE_LO_W;

  // Record operation of each command code
  localparam rec_op_e REQUEST_OP[4] = '{REC_FW_READ, REC_FW_WRITE, REC_RESET, REC_FLUSH};

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  logic       [ BASE_LO_W-1:0] base_lo;
  logic       [ BASE_HI_W-1:0] base_hi;
  logic       [           4:0] block_bits;
  fw_op_e                      cmd_op;
  logic       [     DIE_W-1:0] cmd_die;
  logic       [   BLOCK_W-1:0] cmd_block;
  eu_record_t                  write_record;
  eu_record_t                  request_record;
  eu_record_t                  response_record;
  logic                        response_error;
  logic                        error_write;
  logic       [     DIE_W-1:0] error_die;
  logic       [   BLOCK_W-1:0] error_block;
  logic                        requesting;
  logic                        placing;
  logic                        waiting;

  logic                        busy;
  logic                        start;
  logic                        accepted;
  logic                        placed;
  logic                        answered;
  logic                        expects_response;
  logic       [APB_DATA_W-1:0] image;
  logic       [APB_DATA_W-1:0] next;
  logic                        cmd_sel;
  rec_op_e                     request_op;

  assign busy    = requesting || placing || waiting;
  assign cmd_sel = (bus.offset == REC_CMD_OFFSET);

  // ---------------------------------------------------------------------------
  // Register image of the addressed word
  // ---------------------------------------------------------------------------
  always_comb begin
    hit   = 1'b1;
    image = '0;
    case (bus.offset)
      REC_BASE_LO_OFFSET: image = base_lo;
      REC_BASE_HI_OFFSET: image[BASE_HI_W-1:0] = base_hi;
      REC_BLOCK_OFFSET:   image[4:0] = block_bits;
      REC_CMD_OFFSET: begin
        image[1:0]                      = cmd_op;
        image[REC_CMD_DIE_LSB+:DIE_W]   = cmd_die;
        image[REC_CMD_BLK_LSB+:BLOCK_W] = cmd_block;
      end
      REC_WDATA_OFFSET:   image = write_record;
      REC_STATUS_OFFSET: begin
        image[0]           = busy;
        image[REC_ERR_BIT] = response_error;
      end
      REC_RDATA_OFFSET:   image = response_record;
      REC_ERR_ADDR_OFFSET: begin
        image[0]                        = error_write;
        image[REC_ERR_DIE_LSB+:DIE_W]   = error_die;
        image[REC_ERR_BLK_LSB+:BLOCK_W] = error_block;
      end
      default:            hit = 1'b0;
    endcase
  end

  assign next  = merge(image, bus.wdata, bus.wstrb);

  // A command write while a command runs is ignored
  assign start = bus.wr && cmd_sel && !busy;

  // ---------------------------------------------------------------------------
  // Table and command registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_lo        <= '0;
      base_hi        <= '0;
      block_bits     <= BLOCK_BITS_RESET;
      cmd_op         <= FW_OP_READ;
      request_op     <= REQUEST_OP[FW_OP_READ];
      cmd_die        <= '0;
      cmd_block      <= '0;
      write_record   <= '0;
      request_record <= '0;
    end else begin
      if (bus.wr) begin
        case (bus.offset)
          REC_BASE_LO_OFFSET: base_lo <= next;
          REC_BASE_HI_OFFSET: base_hi <= next[BASE_HI_W-1:0];
          REC_BLOCK_OFFSET:   block_bits <= next[4:0];
          REC_WDATA_OFFSET:   write_record <= next;
          default:            ;
        endcase
      end
      if (start) begin
        cmd_op         <= fw_op_e'(next[1:0]);
        request_op     <= REQUEST_OP[next[1:0]];
        cmd_die        <= next[REC_CMD_DIE_LSB+:DIE_W];
        cmd_block      <= next[REC_CMD_BLK_LSB+:BLOCK_W];
        request_record <= write_record;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command sequence
  // ---------------------------------------------------------------------------
  // The request and wait phases are flags of their own, so req_valid and the
  // request code leave flops. A write or reset ends only when eu_rec itself
  // has taken it, because the arbiter can hold it behind earlier words while
  // later lookups of the sequencer reach the cache.
  assign expects_response = (cmd_op == FW_OP_READ) || (cmd_op == FW_OP_FLUSH);
  assign accepted         = requesting && fw_rec.req_ready;
  assign placed           = placing && fw_rec.req_taken;
  assign answered         = waiting && fw_rec.rsp_valid && (fw_rec.rsp_op == request_op);
  assign done             = placed || answered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requesting      <= 1'b0;
      placing         <= 1'b0;
      waiting         <= 1'b0;
      response_record <= '0;
      response_error  <= 1'b0;
    end else begin
      if (start) begin
        requesting <= 1'b1;
      end else if (accepted) begin
        requesting <= 1'b0;
      end
      if (accepted && !expects_response) begin
        placing <= 1'b1;
      end else if (placed) begin
        placing <= 1'b0;
      end
      if (accepted && expects_response) begin
        waiting <= 1'b1;
      end else if (answered) begin
        waiting <= 1'b0;
      end
      if (placed) begin
        response_error <= 1'b0;
      end
      if (answered) begin
        response_error <= fw_rec.rsp_err;
        if (cmd_op == FW_OP_READ) begin
          response_record <= fw_rec.rsp_record;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Most recent record error response
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_write <= 1'b0;
      error_die   <= '0;
      error_block <= '0;
    end else if (error_valid) begin
      error_write <= error_write_in;
      error_die   <= error_die_in;
      error_block <= error_block_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Record port, read data and configuration
  // ---------------------------------------------------------------------------
  assign fw_rec.req_valid  = requesting;
  assign fw_rec.req_op     = request_op;
  assign fw_rec.req_id     = '0;
  assign fw_rec.req_die    = cmd_die;
  assign fw_rec.req_block  = cmd_block;
  assign fw_rec.req_record = request_record;

  assign rdata = image;

  assign rec_cfg.table_base = {base_hi, base_lo};
  assign rec_cfg.block_bits = block_bits;

endmodule
