// =============================================================================
// eu_gate_ports.svh : ports, control outputs and idle inputs of the top bench
// =============================================================================

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  // The clock starts low in its declaration, because Icarus takes an
  // assignment at time 0 as a falling edge from X.
  logic                    clk = 1'b0;
  logic                    rst_n;
  logic [  APB_ADDR_W-1:0] paddr;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [             3:0] pstrb;
  logic [             2:0] pprot;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;

  logic                    req_valid;
  logic                    req_ready;
  logic [       TAG_W-1:0] req_tag;
  logic [       DIE_W-1:0] req_die;
  logic [     BLOCK_W-1:0] req_block;
  logic [      PAGE_W-1:0] req_page;
  logic [       CWI_W-1:0] req_cw;
  logic [     PTYPE_W-1:0] req_ptype;
  logic                    req_stripe_en;
  logic [     GROUP_W-1:0] req_stripe_group;
  logic [  DEADLINE_W-1:0] req_deadline;

  logic                    desc_valid;
  logic                    desc_ready;
  logic [       JOB_W-1:0] desc_job;
  logic [       DIE_W-1:0] desc_die;
  logic [     BLOCK_W-1:0] desc_block;
  logic [      PAGE_W-1:0] desc_page;
  logic [       CWI_W-1:0] desc_cw;
  logic [    OFFSET_W-1:0] desc_offset;
  logic                    desc_sensings;
  logic [    OFFSET_W-1:0] desc_soft_delta;
  logic [             1:0] desc_pool;
  logic                    desc_patrol;
  logic                    die_credit_valid;
  logic [       DIE_W-1:0] die_credit_die;
  logic [   NUM_POOLS-1:0] slot_credit;

  logic                    rd_tvalid;
  logic                    rd_tready;
  logic [      BEAT_W-1:0] rd_tdata;
  logic [       JOB_W-1:0] rd_tuser_job;
  logic [             1:0] rd_tuser_plane;
  logic                    rd_tuser_error;
  logic                    rd_tlast;

  logic                    host_tvalid;
  logic                    host_tready;
  logic [      BEAT_W-1:0] host_tdata;
  logic [       TAG_W-1:0] host_tid;
  logic [    STATUS_W-1:0] host_tuser;
  logic                    host_tlast;

  logic [    AXI_ID_W-1:0] m_axi_awid;
  logic [  AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [             7:0] m_axi_awlen;
  logic [             2:0] m_axi_awsize;
  logic [             1:0] m_axi_awburst;
  logic                    m_axi_awvalid;
  logic                    m_axi_awready;
  logic [  AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_DATA_W/8-1:0] m_axi_wstrb;
  logic                    m_axi_wlast;
  logic                    m_axi_wvalid;
  logic                    m_axi_wready;
  logic [    AXI_ID_W-1:0] m_axi_bid;
  logic [             1:0] m_axi_bresp;
  logic                    m_axi_bvalid;
  logic                    m_axi_bready;
  logic [    AXI_ID_W-1:0] m_axi_arid;
  logic [  AXI_ADDR_W-1:0] m_axi_araddr;
  logic [             7:0] m_axi_arlen;
  logic [             2:0] m_axi_arsize;
  logic [             1:0] m_axi_arburst;
  logic                    m_axi_arvalid;
  logic                    m_axi_arready;
  logic [    AXI_ID_W-1:0] m_axi_rid;
  logic [  AXI_DATA_W-1:0] m_axi_rdata;
  logic [             1:0] m_axi_rresp;
  logic                    m_axi_rlast;
  logic                    m_axi_rvalid;
  logic                    m_axi_rready;

  logic                    enc_in_tvalid;
  logic                    enc_in_tready;
  logic [      BEAT_W-1:0] enc_in_tdata;
  logic [      WTAG_W-1:0] enc_in_tid;
  logic                    enc_in_tlast;
  logic                    enc_out_tvalid;
  logic                    enc_out_tready;
  logic [      BEAT_W-1:0] enc_out_tdata;
  logic [      WTAG_W-1:0] enc_out_tid;
  logic                    enc_out_tuser;
  logic                    enc_out_tlast;

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  function automatic logic [19:0] control();
    return {
      pready,
      pslverr,
      irq,
      req_ready,
      desc_valid,
      slot_credit,
      rd_tready,
      host_tvalid,
      host_tlast,
      m_axi_awvalid,
      m_axi_wvalid,
      m_axi_wlast,
      m_axi_bready,
      m_axi_arvalid,
      m_axi_rready,
      enc_in_tready,
      enc_out_tvalid,
      enc_out_tlast
    };
  endfunction

  task automatic show_control();
    $display("  pready %b pslverr %b irq %b req_ready %b desc_valid %b slot_credit %b", pready,
             pslverr, irq, req_ready, desc_valid, slot_credit);
    $display("  rd_tready %b host_tvalid %b host_tlast %b enc_in_tready %b enc_out_tvalid %b",
             rd_tready, host_tvalid, host_tlast, enc_in_tready, enc_out_tvalid);
    $display("  enc_out_tlast %b awvalid %b wvalid %b wlast %b bready %b arvalid %b rready %b",
             enc_out_tlast, m_axi_awvalid, m_axi_wvalid, m_axi_wlast, m_axi_bready,
             m_axi_arvalid, m_axi_rready);
  endtask

  // ---------------------------------------------------------------------------
  // Idle inputs
  // ---------------------------------------------------------------------------
  task automatic drive_idle(input logic host_ready);
    paddr            = '0;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    pwdata           = '0;
    pstrb            = '0;
    pprot            = '0;
    req_valid        = 1'b0;
    req_tag          = '0;
    req_die          = '0;
    req_block        = '0;
    req_page         = '0;
    req_cw           = '0;
    req_ptype        = '0;
    req_stripe_en    = 1'b0;
    req_stripe_group = '0;
    req_deadline     = '0;
    desc_ready       = 1'b1;
    die_credit_valid = 1'b0;
    die_credit_die   = '0;
    rd_tvalid        = 1'b0;
    rd_tdata         = '0;
    rd_tuser_job     = '0;
    rd_tuser_plane   = '0;
    rd_tuser_error   = 1'b0;
    rd_tlast         = 1'b0;
    host_tready      = host_ready;
    m_axi_awready    = 1'b1;
    m_axi_wready     = 1'b1;
    m_axi_bid        = '0;
    m_axi_bresp      = '0;
    m_axi_bvalid     = 1'b0;
    m_axi_arready    = 1'b1;
    m_axi_rid        = '0;
    m_axi_rdata      = '0;
    m_axi_rresp      = '0;
    m_axi_rlast      = 1'b0;
    m_axi_rvalid     = 1'b0;
    enc_in_tvalid    = 1'b0;
    enc_in_tdata     = '0;
    enc_in_tid       = '0;
    enc_in_tlast     = 1'b0;
    enc_out_tready   = 1'b1;
  endtask
