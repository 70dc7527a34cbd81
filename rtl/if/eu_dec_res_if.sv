// =============================================================================
// eu_dec_res_if.sv : decoder header and systematic beats to eu_out
// =============================================================================

interface eu_dec_res_if;
  import eu_pkg::*;

  logic              valid;
  logic              ready;
  logic              hdr;
  logic [JOB_W-1:0]  job;
  logic              ok;
  path_e             path;
  logic [ITER_W-1:0] iterations;
  logic [CORR_W-1:0] corrected;
  logic [BEAT_W-1:0] data;
  logic              last;

  modport src(output valid, hdr, job, ok, path, iterations, corrected, data, last, input ready);
  modport dst(input valid, hdr, job, ok, path, iterations, corrected, data, last, output ready);
endinterface
