// =============================================================================
// eu_xor.sv : die-parity rebuild from stripe members
// =============================================================================

module eu_xor
  import eu_pkg::*;
#(
    parameter int NUM_JOBS = 256,
    parameter int NUM_ACC  = 2
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  eu_stripe_cfg_t       stripes,
           eu_rebuild_if.rebuild rebuild,
           eu_member_if.rebuild  member,
           eu_member_beat_if.dst member_beat,
           eu_slot_rd_if.reader  bulk_rd,
           eu_dec_res_if.src     res,
    output eu_xor_evt_t          evt,
    output eu_xor_stat_t         stat
);

  localparam int ACC_IDX_W = (NUM_ACC > 1) ? $clog2(NUM_ACC) : 1;
  localparam int FLIGHT_W = $clog2(ACC_MEMBERS + 1);
  localparam int COUNT_W = DIE_W + 1;
  localparam int EVT_SOURCES = 2 * NUM_ACC + 1;
  localparam int EVT_IDX_W = $clog2(EVT_SOURCES);
  localparam int EVT_DEPTH = 2;
  localparam int CLEAN_DEPTH = ACC_MEMBERS * NUM_ACC;
  localparam int BUSY_W = $bits(stat.acc_busy);
  localparam int QUEUE_CNT_W = $clog2(NUM_JOBS + 1);
  localparam logic [QUEUE_CNT_W-1:0] QUEUE_FULL = QUEUE_CNT_W'(NUM_JOBS);
  localparam logic [$clog2(EVT_DEPTH+1)-1:0] EVT_FULL = ($clog2(EVT_DEPTH + 1))'(EVT_DEPTH);

  typedef struct packed {
    logic [JOB_W-1:0]      job;
    logic [DIE_W-1:0]      die;
    logic [BLOCK_W-1:0]    block;
    logic [PAGE_W-1:0]     page;
    logic [CWI_W-1:0]      cw;
    logic [PTYPE_W-1:0]    ptype;
    logic [GROUP_W-1:0]    group;
    logic [DEADLINE_W-1:0] deadline;
  } request_t;

  typedef struct packed {
    logic [JOB_W-1:0] job;
    rebuild_evt_e     kind;
  } event_t;

  typedef enum logic [2:0] {
    ACC_IDLE,
    ACC_RUN,
    ACC_CLOSE,
    ACC_STREAM,
    ACC_REPORT
  } acc_state_e;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  request_t                                             queue_in;
  request_t                                             queue_out;
  logic                                                 queue_valid;
  logic                                                 queue_pop;
  logic         [ $clog2(NUM_JOBS+1)-1:0]               queue_count;
  // The queue, event and clean FIFOs are written only while they have room,
  // so their in_ready flags are left to the checker.
  // verilator lint_off UNUSEDSIGNAL
  logic                                                 queue_in_ready;
  logic                                                 evt_in_ready;
  logic                                                 clean_push_ready;
  // verilator lint_on UNUSEDSIGNAL

  logic                                                 head_valid;
  request_t                                             head;
  logic         [            GROUP_W-1:0]               next_group;
  logic         [              JOB_W-1:0]               next_job;
  logic                                                 head_ended;
  logic         [           MAX_DIES-1:0]               head_group;
  logic         [           MAX_DIES-1:0]               head_others;
  logic                                                 head_bad;
  logic                                                 head_take;
  logic                                                 head_event;
  logic                                                 head_done;
  logic                                                 free_any;
  logic         [          ACC_IDX_W-1:0]               free_idx;

  acc_state_e                                           acc_state        [NUM_ACC];
  request_t                                             acc_req          [NUM_ACC];
  logic         [           MAX_DIES-1:0]               acc_remaining    [NUM_ACC];
  logic         [           FLIGHT_W-1:0]               acc_flight       [NUM_ACC];
  logic         [           FLIGHT_W-1:0]               acc_clean_owed   [NUM_ACC];
  logic         [            COUNT_W-1:0]               acc_released     [NUM_ACC];
  logic         [            COUNT_W-1:0]               acc_sections     [NUM_ACC];
  logic                                                 acc_odd          [NUM_ACC];
  logic                                                 acc_aborted      [NUM_ACC];
  logic                                                 acc_abort_owed   [NUM_ACC];
  logic                                                 acc_ended        [NUM_ACC];
  rebuild_evt_e                                         acc_final        [NUM_ACC];

  logic         [            NUM_ACC-1:0]               acc_idle;
  logic         [            NUM_ACC-1:0]               acc_run;
  logic         [            NUM_ACC-1:0]               acc_keep;
  logic         [            NUM_ACC-1:0]               acc_clear;
  logic         [            NUM_ACC-1:0][   JOB_W-1:0] acc_owner;
  logic         [            NUM_ACC-1:0]               acc_drained;
  logic         [            NUM_ACC-1:0]               acc_wants;
  logic         [            NUM_ACC-1:0][MAX_DIES-1:0] acc_lowest;
  logic         [            NUM_ACC-1:0][   DIE_W-1:0] acc_lowest_die;

  logic                                                 pick_any;
  logic         [            NUM_ACC-1:0]               pick;
  logic         [          ACC_IDX_W-1:0]               pick_idx;
  logic                                                 req_load;
  logic                                                 req_fire;

  logic                                                 rpt_match;
  logic         [            NUM_ACC-1:0]               rpt_hit;
  logic         [            NUM_ACC-1:0]               rpt_fail;

  logic         [        EVT_SOURCES-1:0]               evt_want;
  event_t       [        EVT_SOURCES-1:0]               evt_offer;
  logic         [        EVT_SOURCES-1:0]               evt_gnt;
  logic         [          EVT_IDX_W-1:0]               evt_gnt_idx;
  logic                                                 evt_push;
  event_t                                               evt_out;
  logic         [$clog2(EVT_DEPTH+1)-1:0]               evt_count;

  logic                                                 clean_push;
  logic                                                 stream_valid;
  logic         [          ACC_IDX_W-1:0]               stream_acc;
  logic         [              JOB_W-1:0]               stream_job;
  logic                                                 stream_flip;
  logic                                                 stream_done;
  logic         [          ACC_IDX_W-1:0]               stream_done_acc;
  logic                                                 drain_valid;
  logic         [          ACC_IDX_W-1:0]               drain_acc;
  logic                                                 drain_clean;
  logic         [            NUM_ACC-1:0]               stream_wants;
  logic         [             BUSY_W-1:0]               busy_count;

  // ---------------------------------------------------------------------------
  // Request queue in arrival order
  // ---------------------------------------------------------------------------
  always_comb begin
    queue_in.job      = rebuild.req_job;
    queue_in.die      = rebuild.req_die;
    queue_in.block    = rebuild.req_block;
    queue_in.page     = rebuild.req_page;
    queue_in.cw       = rebuild.req_cw;
    queue_in.ptype    = rebuild.req_ptype;
    queue_in.group    = rebuild.req_group;
    queue_in.deadline = rebuild.req_deadline;
  end

  eu_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(NUM_JOBS)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rebuild.req_valid && rebuild.req_ready),
      .in_ready (queue_in_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_out),
      .count    (queue_count)
  );

  // Ready from the count alone keeps the head decision off the request port
  assign rebuild.req_ready = (queue_count != QUEUE_FULL);
  assign queue_pop = queue_valid && (!head_valid || head_done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (queue_pop) begin
      head_valid <= 1'b1;
    end else if (head_done) begin
      head_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      head <= queue_out;
    end
  end

  // Group members and ended flag of the head, from the table and flags as
  // they stood a cycle before, so that neither input reaches the queue pop
  assign next_group = queue_pop ? queue_out.group : head.group;
  assign next_job   = queue_pop ? queue_out.job : head.job;

  always_ff @(posedge clk) begin
    head_group <= stripes[next_group].members;
    head_ended <= rebuild.ended[next_job];
  end

  // ---------------------------------------------------------------------------
  // Head: drop, fail at once, or take a free accumulator
  // ---------------------------------------------------------------------------
  always_comb begin
    free_any = 1'b0;
    free_idx = '0;
    for (int a = NUM_ACC - 1; a >= 0; a--) begin
      if (acc_idle[a]) begin
        free_any = 1'b1;
        free_idx = ACC_IDX_W'(unsigned'(a));
      end
    end
  end

  assign head_others = head_group & ~(MAX_DIES'(1) << head.die);
  assign head_bad = !head_group[head.die] || (head_others == '0);
  assign head_take = head_valid && !head_ended && free_any && !head_bad;
  assign head_event = head_valid && (head_ended || (free_any && head_bad));
  assign head_done = head_take || (head_event && evt_gnt[EVT_SOURCES-1]);

  assign evt_want[EVT_SOURCES-1] = head_event;
  assign evt_offer[EVT_SOURCES-1].job = head.job;
  assign evt_offer[EVT_SOURCES-1].kind = head_ended ? REBUILD_DROPPED : REBUILD_FAILED;

  // ---------------------------------------------------------------------------
  // Accumulator control
  // ---------------------------------------------------------------------------
  assign rpt_match = (rpt_hit != '0);

  for (genvar a = 0; a < NUM_ACC; a++) begin : g_acc
    logic taken;
    logic loaded;
    logic reported;
    logic drained_section;
    logic drained_clean;
    logic streamed;

    assign taken = head_take && (int'(free_idx) == a);
    assign loaded = req_load && pick[a];
    assign rpt_hit[a] = member.rpt_valid && (int'(member.rpt_acc) == a) && acc_run[a] &&
        (acc_owner[a] == member.rpt_parent);
    assign reported = rpt_hit[a];
    assign rpt_fail[a] = member.rpt_valid && (int'(member.rpt_acc) == a) &&
        (member.rpt_result == MEMBER_FAILED);
    assign drained_section = drain_valid && !drain_clean && (int'(drain_acc) == a);
    assign drained_clean = drain_valid && drain_clean && (int'(drain_acc) == a);
    assign streamed = stream_done && (int'(stream_done_acc) == a);

    assign acc_idle[a] = (acc_state[a] == ACC_IDLE);
    assign acc_run[a] = (acc_state[a] == ACC_RUN);
    assign acc_keep[a] = acc_run[a] && !acc_aborted[a] && !acc_ended[a];
    assign acc_clear[a] = taken;
    assign acc_owner[a] = acc_req[a].job;

    // Clean reads that wait count against the in-flight limit, so the clean
    // queue and the rebuild pool stay bounded
    assign acc_wants[a] = acc_keep[a] && (acc_remaining[a] != '0) &&
        ((acc_flight[a] + acc_clean_owed[a]) < FLIGHT_W'(ACC_MEMBERS));

    assign acc_drained[a] = (acc_flight[a] == '0) && (acc_clean_owed[a] == '0) &&
        (acc_released[a] == acc_sections[a]) && !acc_abort_owed[a] &&
        (acc_remaining[a] == '0 || acc_aborted[a] || acc_ended[a]);

    eu_xor_lowest u_lowest (
        .mask  (acc_remaining[a]),
        .onehot(acc_lowest[a]),
        .index (acc_lowest_die[a])
    );

    // State
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        acc_state[a] <= ACC_IDLE;
        acc_final[a] <= REBUILD_FAILED;
      end else begin
        case (acc_state[a])
          ACC_IDLE: begin
            if (taken) begin
              acc_state[a] <= ACC_RUN;
            end
          end
          ACC_RUN: begin
            if (acc_drained[a]) begin
              acc_state[a] <= ACC_CLOSE;
            end
          end
          ACC_CLOSE: begin
            if (acc_ended[a]) begin
              acc_state[a] <= ACC_REPORT;
              acc_final[a] <= REBUILD_DROPPED;
            end else if (acc_aborted[a]) begin
              acc_state[a] <= ACC_REPORT;
              acc_final[a] <= REBUILD_FAILED;
            end else begin
              acc_state[a] <= ACC_STREAM;
              acc_final[a] <= REBUILD_STREAMED;
            end
          end
          ACC_STREAM: begin
            if (streamed) begin
              acc_state[a] <= ACC_REPORT;
            end
          end
          ACC_REPORT: begin
            if (evt_gnt[NUM_ACC+a]) begin
              acc_state[a] <= ACC_IDLE;
            end
          end
          default: begin
            acc_state[a] <= ACC_IDLE;
          end
        endcase
      end
    end

    // Owner request, sampled group and member progress
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        acc_req[a]        <= '0;
        acc_remaining[a]  <= '0;
        acc_flight[a]     <= '0;
        acc_clean_owed[a] <= '0;
        acc_released[a]   <= '0;
        acc_sections[a]   <= '0;
        acc_odd[a]        <= 1'b0;
        acc_aborted[a]    <= 1'b0;
        acc_abort_owed[a] <= 1'b0;
        acc_ended[a]      <= 1'b0;
      end else if (taken) begin
        acc_req[a]        <= head;
        acc_remaining[a]  <= head_others;
        acc_flight[a]     <= '0;
        acc_clean_owed[a] <= '0;
        acc_released[a]   <= '0;
        acc_sections[a]   <= '0;
        acc_odd[a]        <= 1'b0;
        acc_aborted[a]    <= 1'b0;
        acc_abort_owed[a] <= 1'b0;
        acc_ended[a]      <= 1'b0;
      end else begin
        if (acc_state[a] != ACC_IDLE && rebuild.ended[acc_owner[a]]) begin
          acc_ended[a] <= 1'b1;
        end

        if (loaded) begin
          acc_remaining[a] <= acc_remaining[a] & ~acc_lowest[a];
          acc_odd[a]       <= !acc_odd[a];
        end
        acc_flight[a] <= acc_flight[a] + FLIGHT_W'(loaded) - FLIGHT_W'(reported);

        // The abort is owed once, by the first failed member
        if (reported && member.rpt_result == MEMBER_FAILED) begin
          acc_aborted[a] <= 1'b1;
        end
        if (evt_gnt[a]) begin
          acc_abort_owed[a] <= 1'b0;
        end else if (reported && member.rpt_result == MEMBER_FAILED && !acc_aborted[a]) begin
          acc_abort_owed[a] <= 1'b1;
        end

        if (reported && member.rpt_result == MEMBER_RELEASED) begin
          acc_released[a] <= acc_released[a] + 1'b1;
        end
        if (drained_section) begin
          acc_sections[a] <= acc_sections[a] + 1'b1;
        end

        acc_clean_owed[a] <= acc_clean_owed[a] +
            FLIGHT_W'(reported && member.rpt_result == MEMBER_CLEAN) - FLIGHT_W'(drained_clean);
      end
    end

    // Events: the abort first, then the end of the rebuild
    assign evt_want[a]               = acc_abort_owed[a];
    assign evt_offer[a].job          = acc_owner[a];
    assign evt_offer[a].kind         = REBUILD_ABORT;
    assign evt_want[NUM_ACC+a]       = (acc_state[a] == ACC_REPORT);
    assign evt_offer[NUM_ACC+a].job  = acc_owner[a];
    assign evt_offer[NUM_ACC+a].kind = acc_final[a];

    assign stream_wants[a]           = (acc_state[a] == ACC_STREAM);
  end

  // ---------------------------------------------------------------------------
  // Member requests, one accumulator a cycle
  // ---------------------------------------------------------------------------
  eu_rr_arb #(
      .N(NUM_ACC)
  ) u_member_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (acc_wants),
      .take   (req_load),
      .gnt    (pick),
      .gnt_idx(pick_idx),
      .any    (pick_any)
  );

  // A failure report holds off the request of its accumulator in its own
  // cycle, before the abort flag is set. The hold-off acts on the pick and
  // skips the owner compare, to keep the report port off the arbiter and the
  // request fields, so a failure report of another parent holds it off too.
  assign req_fire = member.req_valid && member.req_ready;
  assign req_load = pick_any && ((pick & rpt_fail) == '0) &&
      (!member.req_valid || member.req_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member.req_valid <= 1'b0;
    end else if (req_load) begin
      member.req_valid <= 1'b1;
    end else if (req_fire) begin
      member.req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member.req_parent   <= '0;
      member.req_acc      <= '0;
      member.req_die      <= '0;
      member.req_block    <= '0;
      member.req_page     <= '0;
      member.req_cw       <= '0;
      member.req_ptype    <= '0;
      member.req_deadline <= '0;
    end else if (req_load) begin
      member.req_parent   <= acc_req[pick_idx].job;
      member.req_acc      <= ACC_W'(pick_idx);
      member.req_die      <= acc_lowest_die[pick_idx];
      member.req_block    <= acc_req[pick_idx].block;
      member.req_page     <= acc_req[pick_idx].page;
      member.req_cw       <= acc_req[pick_idx].cw;
      member.req_ptype    <= acc_req[pick_idx].ptype;
      member.req_deadline <= acc_req[pick_idx].deadline;
    end
  end

  // ---------------------------------------------------------------------------
  // Rebuild events
  // ---------------------------------------------------------------------------
  always_comb begin
    evt_gnt     = '0;
    evt_gnt_idx = '0;
    for (int s = EVT_SOURCES - 1; s >= 0; s--) begin
      if (evt_want[s]) begin
        evt_gnt_idx = EVT_IDX_W'(unsigned'(s));
      end
    end
    if (evt_want != '0 && evt_count != EVT_FULL) begin
      evt_gnt[evt_gnt_idx] = 1'b1;
    end
  end

  assign evt_push = (evt_gnt != '0);

  eu_fifo #(
      .WIDTH($bits(event_t)),
      .DEPTH(EVT_DEPTH)
  ) u_evt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (evt_push),
      .in_ready (evt_in_ready),
      .in_data  (evt_offer[evt_gnt_idx]),
      .out_valid(rebuild.evt_valid),
      .out_ready(rebuild.evt_ready),
      .out_data (evt_out),
      .count    (evt_count)
  );

  assign rebuild.evt_job  = evt_out.job;
  assign rebuild.evt_kind = evt_out.kind;

  // ---------------------------------------------------------------------------
  // Stream hand-over
  // ---------------------------------------------------------------------------
  always_comb begin
    stream_valid = 1'b0;
    stream_acc   = '0;
    for (int a = NUM_ACC - 1; a >= 0; a--) begin
      if (stream_wants[a]) begin
        stream_valid = 1'b1;
        stream_acc   = ACC_IDX_W'(unsigned'(a));
      end
    end
  end

  // An even member count leaves both CRC fields off by K
  assign stream_job  = acc_owner[stream_acc];
  assign stream_flip = !acc_odd[stream_acc];

  assign clean_push  = member.rpt_valid && member.rpt_result == MEMBER_CLEAN;

  eu_xor_data #(
      .NUM_ACC    (NUM_ACC),
      .CLEAN_DEPTH(CLEAN_DEPTH)
  ) u_data (
      .clk            (clk),
      .rst_n          (rst_n),
      .acc_run        (acc_run),
      .acc_keep       (acc_keep),
      .acc_clear      (acc_clear),
      .acc_owner      (acc_owner),
      .clean_valid    (clean_push),
      .clean_ready    (clean_push_ready),
      .clean_acc      (ACC_IDX_W'(member.rpt_acc)),
      .clean_slot     (member.rpt_slot),
      .clean_counted  (rpt_match),
      .stream_valid   (stream_valid),
      .stream_acc     (stream_acc),
      .stream_job     (stream_job),
      .stream_flip    (stream_flip),
      .stream_done    (stream_done),
      .stream_done_acc(stream_done_acc),
      .drain_valid    (drain_valid),
      .drain_acc      (drain_acc),
      .drain_clean    (drain_clean),
      .member_beat    (member_beat),
      .bulk_rd        (bulk_rd),
      .res            (res)
  );

  // ---------------------------------------------------------------------------
  // Events and status
  // ---------------------------------------------------------------------------
  // Pulses leave a cycle late, to keep the request ports and the group table
  // off the counter inputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt.started <= head_take || (head_event && !head_ended && evt_gnt[EVT_SOURCES-1]);
      evt.member <= req_fire;
      evt.rebuilt <= evt_push && evt_offer[evt_gnt_idx].kind == REBUILD_STREAMED;
      evt.failed  <= evt_push && (evt_offer[evt_gnt_idx].kind == REBUILD_FAILED ||
          evt_offer[evt_gnt_idx].kind == REBUILD_DROPPED);
    end
  end

  always_comb begin
    busy_count = '0;
    for (int a = 0; a < NUM_ACC; a++) begin
      busy_count = busy_count + BUSY_W'(!acc_idle[a]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat <= '0;
    end else begin
      stat.acc_busy <= busy_count;
    end
  end

endmodule
