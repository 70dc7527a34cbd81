// =============================================================================
// eu_tb_if.sv : testbench port bundles of the top level
// =============================================================================

// Classes drive and sample these signals through virtual interfaces, which lint cannot see
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */

// -----------------------------------------------------------------------------
// Clock, reset and cycle count
// -----------------------------------------------------------------------------
interface eu_tb_clk_if (
    input logic clk
);
  logic   rst_n;
  logic   irq;
  longint cycle;
endinterface

// -----------------------------------------------------------------------------
// Configuration (APB4)
// -----------------------------------------------------------------------------
interface eu_tb_apb_if (
    input logic clk
);
  import eu_pkg::*;
  logic [APB_ADDR_W-1:0] paddr;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
endinterface

// -----------------------------------------------------------------------------
// Read requests
// -----------------------------------------------------------------------------
interface eu_tb_req_if (
    input logic clk
);
  import eu_pkg::*;
  logic                  valid;
  logic                  ready;
  logic [     TAG_W-1:0] tag;
  logic [     DIE_W-1:0] die;
  logic [   BLOCK_W-1:0] block;
  logic [    PAGE_W-1:0] page;
  logic [     CWI_W-1:0] cw;
  logic [   PTYPE_W-1:0] ptype;
  logic                  stripe_en;
  logic [   GROUP_W-1:0] stripe_group;
  logic [DEADLINE_W-1:0] deadline;
endinterface

// -----------------------------------------------------------------------------
// Read descriptors, credits and read data
// -----------------------------------------------------------------------------
interface eu_tb_chan_if (
    input logic clk
);
  import eu_pkg::*;
  logic                 desc_valid;
  logic                 desc_ready;
  logic [    JOB_W-1:0] desc_job;
  logic [    DIE_W-1:0] desc_die;
  logic [  BLOCK_W-1:0] desc_block;
  logic [   PAGE_W-1:0] desc_page;
  logic [    CWI_W-1:0] desc_cw;
  logic [ OFFSET_W-1:0] desc_offset;
  logic                 desc_sensings;
  logic [ OFFSET_W-1:0] desc_soft_delta;
  logic [          1:0] desc_pool;
  logic                 desc_patrol;
  logic                 die_credit_valid;
  logic [    DIE_W-1:0] die_credit_die;
  logic [NUM_POOLS-1:0] slot_credit;

  logic                 rd_tvalid;
  logic                 rd_tready;
  logic [   BEAT_W-1:0] rd_tdata;
  logic [    JOB_W-1:0] rd_tuser_job;
  logic [          1:0] rd_tuser_plane;
  logic                 rd_tuser_error;
  logic                 rd_tlast;
endinterface

// -----------------------------------------------------------------------------
// Host data
// -----------------------------------------------------------------------------
interface eu_tb_host_if (
    input logic clk
);
  import eu_pkg::*;
  logic                          tvalid;
  logic                          tready;
  logic [            BEAT_W-1:0] tdata;
  logic [             TAG_W-1:0] tid;
  logic [$bits(eu_status_t)-1:0] tuser;
  logic                          tlast;
endinterface

// -----------------------------------------------------------------------------
// Record memory (AXI4)
// -----------------------------------------------------------------------------
interface eu_tb_axi_if (
    input logic clk
);
  import eu_pkg::*;
  logic [    AXI_ID_W-1:0] awid;
  logic [  AXI_ADDR_W-1:0] awaddr;
  logic [             7:0] awlen;
  logic [             2:0] awsize;
  logic [             1:0] awburst;
  logic                    awvalid;
  logic                    awready;
  logic [  AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic                    wlast;
  logic                    wvalid;
  logic                    wready;
  logic [    AXI_ID_W-1:0] bid;
  logic [             1:0] bresp;
  logic                    bvalid;
  logic                    bready;
  logic [    AXI_ID_W-1:0] arid;
  logic [  AXI_ADDR_W-1:0] araddr;
  logic [             7:0] arlen;
  logic [             2:0] arsize;
  logic [             1:0] arburst;
  logic                    arvalid;
  logic                    arready;
  logic [    AXI_ID_W-1:0] rid;
  logic [  AXI_DATA_W-1:0] rdata;
  logic [             1:0] rresp;
  logic                    rlast;
  logic                    rvalid;
  logic                    rready;
endinterface

// -----------------------------------------------------------------------------
// Write-path encoder
// -----------------------------------------------------------------------------
interface eu_tb_enc_if (
    input logic clk
);
  import eu_pkg::*;
  logic              in_tvalid;
  logic              in_tready;
  logic [BEAT_W-1:0] in_tdata;
  logic [WTAG_W-1:0] in_tid;
  logic              in_tlast;
  logic              out_tvalid;
  logic              out_tready;
  logic [BEAT_W-1:0] out_tdata;
  logic [WTAG_W-1:0] out_tid;
  logic              out_tuser;
  logic              out_tlast;
endinterface
