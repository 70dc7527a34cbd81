// =============================================================================
// eu_top.sv : read-recovery subsystem, parameterized core
// =============================================================================

module eu_top
  import eu_pkg::*;
#(
  parameter int NUM_BF        = 4,
  parameter int NUM_MS        = 2,
  parameter int NUM_JOBS      = 256,
  parameter int NORMAL_SLOTS  = 48,
  parameter int SOFT_SLOTS    = 8,
  parameter int REBUILD_SLOTS = 8,
  parameter int NUM_ACC       = 2,
  parameter int REC_ENTRIES   = 2048,
  parameter int REC_MSHRS     = 16,
  parameter int NUM_DIES      = 64,
  parameter int NUM_SECTIONS  = 4,
  parameter int NUM_CURSORS   = 8
) (
  input  logic                    clk,
  input  logic                    rst_n,

  // ---------------------------------------------------------------------------
  // Configuration (APB4)
  // ---------------------------------------------------------------------------
  input  logic [APB_ADDR_W-1:0]   paddr,
  input  logic                    psel,
  input  logic                    penable,
  input  logic                    pwrite,
  input  logic [APB_DATA_W-1:0]   pwdata,
  input  logic [3:0]              pstrb,
  input  logic [2:0]              pprot,
  output logic [APB_DATA_W-1:0]   prdata,
  output logic                    pready,
  output logic                    pslverr,
  output logic                    irq,

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------
  input  logic                    req_valid,
  output logic                    req_ready,
  input  logic [TAG_W-1:0]        req_tag,
  input  logic [DIE_W-1:0]        req_die,
  input  logic [BLOCK_W-1:0]      req_block,
  input  logic [PAGE_W-1:0]       req_page,
  input  logic [CWI_W-1:0]        req_cw,
  input  logic [PTYPE_W-1:0]      req_ptype,
  input  logic                    req_stripe_en,
  input  logic [GROUP_W-1:0]      req_stripe_group,
  input  logic [DEADLINE_W-1:0]   req_deadline,

  // ---------------------------------------------------------------------------
  // Read descriptors and credits
  // ---------------------------------------------------------------------------
  output logic                    desc_valid,
  input  logic                    desc_ready,
  output logic [JOB_W-1:0]        desc_job,
  output logic [DIE_W-1:0]        desc_die,
  output logic [BLOCK_W-1:0]      desc_block,
  output logic [PAGE_W-1:0]       desc_page,
  output logic [CWI_W-1:0]        desc_cw,
  output logic [OFFSET_W-1:0]     desc_offset,
  output logic                    desc_sensings,
  output logic [OFFSET_W-1:0]     desc_soft_delta,
  output logic [1:0]              desc_pool,
  output logic                    desc_patrol,
  input  logic                    die_credit_valid,
  input  logic [DIE_W-1:0]        die_credit_die,
  output logic [NUM_POOLS-1:0]    slot_credit,

  // ---------------------------------------------------------------------------
  // Read data (AXI4-Stream)
  // ---------------------------------------------------------------------------
  input  logic                    rd_tvalid,
  output logic                    rd_tready,
  input  logic [BEAT_W-1:0]       rd_tdata,
  input  logic [JOB_W-1:0]        rd_tuser_job,
  input  logic [1:0]              rd_tuser_plane,
  input  logic                    rd_tuser_error,
  input  logic                    rd_tlast,

  // ---------------------------------------------------------------------------
  // Host data (AXI4-Stream)
  // ---------------------------------------------------------------------------
  output logic                    host_tvalid,
  input  logic                    host_tready,
  output logic [BEAT_W-1:0]       host_tdata,
  output logic [TAG_W-1:0]        host_tid,
  output logic [$bits(eu_status_t)-1:0] host_tuser,
  output logic                    host_tlast,

  // ---------------------------------------------------------------------------
  // Record memory (AXI4 master)
  // ---------------------------------------------------------------------------
  output logic [AXI_ID_W-1:0]     m_axi_awid,
  output logic [AXI_ADDR_W-1:0]   m_axi_awaddr,
  output logic [7:0]              m_axi_awlen,
  output logic [2:0]              m_axi_awsize,
  output logic [1:0]              m_axi_awburst,
  output logic                    m_axi_awvalid,
  input  logic                    m_axi_awready,
  output logic [AXI_DATA_W-1:0]   m_axi_wdata,
  output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
  output logic                    m_axi_wlast,
  output logic                    m_axi_wvalid,
  input  logic                    m_axi_wready,
  input  logic [AXI_ID_W-1:0]     m_axi_bid,
  input  logic [1:0]              m_axi_bresp,
  input  logic                    m_axi_bvalid,
  output logic                    m_axi_bready,
  output logic [AXI_ID_W-1:0]     m_axi_arid,
  output logic [AXI_ADDR_W-1:0]   m_axi_araddr,
  output logic [7:0]              m_axi_arlen,
  output logic [2:0]              m_axi_arsize,
  output logic [1:0]              m_axi_arburst,
  output logic                    m_axi_arvalid,
  input  logic                    m_axi_arready,
  input  logic [AXI_ID_W-1:0]     m_axi_rid,
  input  logic [AXI_DATA_W-1:0]   m_axi_rdata,
  input  logic [1:0]              m_axi_rresp,
  input  logic                    m_axi_rlast,
  input  logic                    m_axi_rvalid,
  output logic                    m_axi_rready,

  // ---------------------------------------------------------------------------
  // Write-path encoder (AXI4-Stream in and out)
  // ---------------------------------------------------------------------------
  input  logic                    enc_in_tvalid,
  output logic                    enc_in_tready,
  input  logic [BEAT_W-1:0]       enc_in_tdata,
  input  logic [WTAG_W-1:0]       enc_in_tid,
  input  logic                    enc_in_tlast,
  output logic                    enc_out_tvalid,
  input  logic                    enc_out_tready,
  output logic [BEAT_W-1:0]       enc_out_tdata,
  output logic [WTAG_W-1:0]       enc_out_tid,
  output logic                    enc_out_tuser,
  output logic                    enc_out_tlast
);

  // ---------------------------------------------------------------------------
  // Unit links
  // ---------------------------------------------------------------------------
  eu_beat_if       beat_link ();
  eu_verdict_if    verdict_link ();
  eu_ctx_if        ctx ();
  eu_arrival_if    arrival ();
  eu_slot_rd_if    clean_rd ();
  eu_slot_rd_if    bulk_rd ();
  eu_slot_rd_if    bulk_client [3] ();
  eu_slot_rel_if   seq_rel ();
  eu_slot_rel_if   out_rel ();
  eu_dispatch_if   bf_dispatch ();
  eu_ms_dispatch_if ms_dispatch ();
  eu_dec_res_if    dec_res ();
  eu_dec_res_if    dec_src [NUM_MS+2] ();
  eu_llr_if        llr_link [NUM_MS] ();
  eu_note_if       note ();
  eu_status_req_if status_req ();
  eu_gate_clr_if   gate_clr ();
  eu_rec_if        seq_rec ();
  eu_rec_if        fw_rec ();
  eu_rec_if        regs_rec ();
  eu_rec_if        patrol_rec ();
  eu_rebuild_if    rebuild ();
  eu_member_if     member ();
  eu_member_beat_if member_beat ();
  eu_patrol_if     patrol ();

  eu_bf_cfg_t       bf_cfg;
  eu_ms_cfg_t       ms_cfg;
  eu_llr_tables_t   llr_tables;
  eu_stripe_cfg_t   stripe_cfg;
  eu_patrol_cfg_t   patrol_cfg;
  eu_pre_cfg_t      pre_cfg;
  eu_seq_cfg_t      seq_cfg;
  eu_rec_cfg_t      rec_cfg;
  eu_ingress_evt_t  ingress_evt;
  eu_out_evt_t      out_evt;
  eu_seq_evt_t      seq_evt;
  eu_rec_evt_t      rec_evt;
  eu_enc_evt_t      enc_evt;
  eu_xor_evt_t      xor_evt;
  eu_patrol_evt_t   patrol_evt;
  eu_ingress_stat_t ingress_stat;
  eu_seq_stat_t     seq_stat;
  eu_out_stat_t     out_stat;
  eu_rec_stat_t     rec_stat;
  eu_xor_stat_t     xor_stat;
  eu_patrol_stat_t  patrol_stat;
  logic [DEADLINE_W-1:0] time_us;
  logic                  llr_release;

  eu_req_t     req;
  eu_desc_t    desc;
  eu_rd_user_t rd_tuser;
  eu_status_t  host_status;

  assign req.tag          = req_tag;
  assign req.die          = req_die;
  assign req.block        = req_block;
  assign req.page         = req_page;
  assign req.cw           = req_cw;
  assign req.ptype        = req_ptype;
  assign req.stripe_en    = req_stripe_en;
  assign req.stripe_group = req_stripe_group;
  assign req.deadline     = req_deadline;

  assign desc_job        = desc.job;
  assign desc_die        = desc.die;
  assign desc_block      = desc.block;
  assign desc_page       = desc.page;
  assign desc_cw         = desc.cw;
  assign desc_offset     = desc.offset;
  assign desc_sensings   = desc.sensings;
  assign desc_soft_delta = desc.soft_delta;
  assign desc_pool       = desc.pool;
  assign desc_patrol     = desc.patrol;

  assign rd_tuser.job        = rd_tuser_job;
  assign rd_tuser.plane      = plane_e'(rd_tuser_plane);
  assign rd_tuser.read_error = rd_tuser_error;

  assign host_tuser = host_status;

  // ---------------------------------------------------------------------------
  // Read path
  // ---------------------------------------------------------------------------
  eu_ingress #(
    .NUM_JOBS     (NUM_JOBS),
    .NORMAL_SLOTS (NORMAL_SLOTS),
    .SOFT_SLOTS   (SOFT_SLOTS),
    .REBUILD_SLOTS(REBUILD_SLOTS)
  ) u_ingress (
    .clk        (clk),
    .rst_n      (rst_n),
    .rd_tvalid  (rd_tvalid),
    .rd_tready  (rd_tready),
    .rd_tdata   (rd_tdata),
    .rd_tuser   (rd_tuser),
    .rd_tlast   (rd_tlast),
    .slot_credit(slot_credit),
    .ctx        (ctx),
    .beat       (beat_link),
    .arrival    (arrival),
    .clean_rd   (clean_rd),
    .bulk_rd    (bulk_rd),
    .seq_rel    (seq_rel),
    .out_rel    (out_rel),
    .evt        (ingress_evt),
    .stat       (ingress_stat)
  );

  eu_precheck u_precheck (
    .clk    (clk),
    .rst_n  (rst_n),
    .cfg    (pre_cfg),
    .beat   (beat_link),
    .verdict(verdict_link)
  );

  // Bulk port: client 0 is the bit-flipping array, client 1 is eu_llr,
  // client 2 is eu_xor reading clean stripe members
  eu_bulk_share #(
    .N(3)
  ) u_bulk_share (
    .clk   (clk),
    .rst_n (rst_n),
    .client(bulk_client),
    .store (bulk_rd)
  );

  // ---------------------------------------------------------------------------
  // Decoders
  // ---------------------------------------------------------------------------
  eu_bf_array #(
    .NUM_BF(NUM_BF)
  ) u_bf_array (
    .clk     (clk),
    .rst_n   (rst_n),
    .cfg     (bf_cfg),
    .dispatch(bf_dispatch),
    .bulk_rd (bulk_client[0]),
    .res     (dec_src[0])
  );

  eu_llr #(
    .NUM_MS(NUM_MS)
  ) u_llr (
    .clk     (clk),
    .rst_n   (rst_n),
    .tables  (llr_tables),
    .dispatch(ms_dispatch),
    .bulk_rd (bulk_client[1]),
    .llr     (llr_link)
  );

  // Soft slot freed by eu_llr, for the soft slot count of eu_seq
  assign llr_release = bulk_client[1].req && bulk_client[1].gnt && bulk_client[1].rel;

  for (genvar i = 0; i < NUM_MS; i++) begin : g_ms
    eu_ms u_ms (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (ms_cfg),
      .ended(rebuild.ended),
      .llr  (llr_link[i]),
      .res  (dec_src[i+1])
    );
  end

  // ---------------------------------------------------------------------------
  // Rebuild
  // ---------------------------------------------------------------------------
  eu_xor #(
    .NUM_JOBS(NUM_JOBS),
    .NUM_ACC (NUM_ACC)
  ) u_xor (
    .clk        (clk),
    .rst_n      (rst_n),
    .stripes    (stripe_cfg),
    .rebuild    (rebuild),
    .member     (member),
    .member_beat(member_beat),
    .bulk_rd    (bulk_client[2]),
    .res        (dec_src[NUM_MS+1]),
    .evt        (xor_evt),
    .stat       (xor_stat)
  );

  // Result link: source 0 is the bit-flipping array, source 1 + i is eu_ms i,
  // and the last source is eu_xor
  eu_res_merge #(
    .N(NUM_MS + 2)
  ) u_res_merge (
    .clk  (clk),
    .rst_n(rst_n),
    .src  (dec_src),
    .dst  (dec_res)
  );

  eu_out #(
    .NUM_JOBS    (NUM_JOBS),
    .NUM_SECTIONS(NUM_SECTIONS)
  ) u_out (
    .clk        (clk),
    .rst_n      (rst_n),
    .verdict    (verdict_link),
    .ctx        (ctx),
    .clean_rd   (clean_rd),
    .rel        (out_rel),
    .dec        (dec_res),
    .status_req (status_req),
    .gate_clr   (gate_clr),
    .note       (note),
    .member     (member_beat),
    .host_tvalid(host_tvalid),
    .host_tready(host_tready),
    .host_tdata (host_tdata),
    .host_tid   (host_tid),
    .host_tuser (host_status),
    .host_tlast (host_tlast),
    .evt        (out_evt),
    .stat       (out_stat)
  );

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  eu_seq #(
    .NUM_JOBS(NUM_JOBS),
    .NUM_DIES(NUM_DIES),
    .NUM_ACC (NUM_ACC),
    .NUM_SOFT(SOFT_SLOTS)
  ) u_seq (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg             (seq_cfg),
    .time_us         (time_us),
    .req_valid       (req_valid),
    .req_ready       (req_ready),
    .req             (req),
    .desc_valid      (desc_valid),
    .desc_ready      (desc_ready),
    .desc            (desc),
    .die_credit_valid(die_credit_valid),
    .die_credit_die  (die_credit_die),
    .ctx             (ctx),
    .verdict         (verdict_link),
    .arrival         (arrival),
    .rel             (seq_rel),
    .bf_dispatch     (bf_dispatch),
    .ms_dispatch     (ms_dispatch),
    .llr_release     (llr_release),
    .note            (note),
    .status_req      (status_req),
    .gate_clr        (gate_clr),
    .rec             (seq_rec),
    .rebuild         (rebuild),
    .member          (member),
    .patrol          (patrol),
    .evt             (seq_evt),
    .stat            (seq_stat)
  );

  eu_patrol #(
    .NUM_CURSORS(NUM_CURSORS),
    .NUM_DIES   (NUM_DIES)
  ) u_patrol (
    .clk  (clk),
    .rst_n(rst_n),
    .cfg  (patrol_cfg),
    .seq  (patrol),
    .rec  (patrol_rec),
    .evt  (patrol_evt),
    .stat (patrol_stat)
  );

  // Firmware record commands share the second record port with patrol results
  eu_rec_arb u_rec_arb (
    .clk   (clk),
    .rst_n (rst_n),
    .first (regs_rec),
    .second(patrol_rec),
    .server(fw_rec)
  );

  eu_rec #(
    .ENTRIES(REC_ENTRIES),
    .MSHRS  (REC_MSHRS)
  ) u_rec (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg          (rec_cfg),
    .seq_port     (seq_rec),
    .fw_port      (fw_rec),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .evt          (rec_evt),
    .stat         (rec_stat)
  );

  eu_regs #(
    .NUM_BF       (NUM_BF),
    .NUM_MS       (NUM_MS),
    .NUM_JOBS     (NUM_JOBS),
    .NORMAL_SLOTS (NORMAL_SLOTS),
    .SOFT_SLOTS   (SOFT_SLOTS),
    .REBUILD_SLOTS(REBUILD_SLOTS),
    .NUM_ACC      (NUM_ACC),
    .REC_ENTRIES  (REC_ENTRIES),
    .NUM_DIES     (NUM_DIES),
    .NUM_SECTIONS (NUM_SECTIONS),
    .NUM_CURSORS  (NUM_CURSORS)
  ) u_regs (
    .clk         (clk),
    .rst_n       (rst_n),
    .paddr       (paddr),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .pprot       (pprot),
    .prdata      (prdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .irq         (irq),
    .bf_cfg      (bf_cfg),
    .ms_cfg      (ms_cfg),
    .llr_tables  (llr_tables),
    .stripe_cfg  (stripe_cfg),
    .patrol_cfg  (patrol_cfg),
    .pre_cfg     (pre_cfg),
    .seq_cfg     (seq_cfg),
    .rec_cfg     (rec_cfg),
    .time_us     (time_us),
    .fw_rec      (regs_rec),
    .ingress_evt (ingress_evt),
    .out_evt     (out_evt),
    .seq_evt     (seq_evt),
    .rec_evt     (rec_evt),
    .enc_evt     (enc_evt),
    .xor_evt     (xor_evt),
    .patrol_evt  (patrol_evt),
    .ingress_stat(ingress_stat),
    .seq_stat    (seq_stat),
    .out_stat    (out_stat),
    .rec_stat    (rec_stat),
    .xor_stat    (xor_stat),
    .patrol_stat (patrol_stat)
  );

  // ---------------------------------------------------------------------------
  // Write path
  // ---------------------------------------------------------------------------
  eu_enc u_enc (
    .clk           (clk),
    .rst_n         (rst_n),
    .enc_in_tvalid (enc_in_tvalid),
    .enc_in_tready (enc_in_tready),
    .enc_in_tdata  (enc_in_tdata),
    .enc_in_tid    (enc_in_tid),
    .enc_in_tlast  (enc_in_tlast),
    .enc_out_tvalid(enc_out_tvalid),
    .enc_out_tready(enc_out_tready),
    .enc_out_tdata (enc_out_tdata),
    .enc_out_tid   (enc_out_tid),
    .enc_out_tuser (enc_out_tuser),
    .enc_out_tlast (enc_out_tlast),
    .evt           (enc_evt)
  );

endmodule
