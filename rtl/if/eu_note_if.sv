// =============================================================================
// eu_note_if.sv : completion and decode notices from eu_out to eu_seq
// =============================================================================

interface eu_note_if;
  import eu_pkg::*;

  logic              valid;
  logic              ready;
  logic [JOB_W-1:0]  job;
  note_src_e         source;
  note_result_e      result;
  logic [ITER_W-1:0] iterations;

  modport src(output valid, job, source, result, iterations, input ready);
  modport dst(input valid, job, source, result, iterations, output ready);
endinterface
