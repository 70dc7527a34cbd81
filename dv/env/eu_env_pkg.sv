// =============================================================================
// eu_env_pkg.sv : top-level testbench environment classes
// =============================================================================

// Constructor arguments take the names of the fields they set, and cycle counts mix
// int and longint freely
/* verilator lint_off VARHIDDEN */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package eu_env_pkg;
  import eu_model_pkg::*;

  `include "eu_env_types.svh"
  `include "eu_env_cfg.svh"
  `include "eu_stripe.svh"
  `include "eu_media.svh"
  `include "eu_bf_search.svh"
  `include "eu_case_file.svh"
  `include "eu_scoreboard.svh"
  `include "eu_patrol_model.svh"
  `include "eu_apb_driver.svh"
  `include "eu_regs_agent.svh"
  `include "eu_req_driver.svh"
  `include "eu_chan_model.svh"
  `include "eu_host_model.svh"
  `include "eu_dram_model.svh"
  `include "eu_enc_agent.svh"
  `include "eu_env.svh"
endpackage
