// =============================================================================
// eu_regs_cfg.sv : ladder, decoder, deadline and job table registers
// =============================================================================

module eu_regs_cfg
  import eu_pkg::*;
  import eu_regs_pkg::*;
#(
    parameter int NUM_JOBS = 256,
    parameter int NUM_ACC  = 2
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  eu_regs_bus_t                  bus,
    output logic                          hit,
    output logic         [APB_DATA_W-1:0] rdata,
    input  logic         [DEADLINE_W-1:0] time_us,
    output eu_bf_cfg_t                    bf_cfg,
    output eu_pre_cfg_t                   pre_cfg,
    output eu_seq_cfg_t                   seq_cfg
);

  localparam logic [JOB_W:0] HOST_LIMIT_RESET = (JOB_W + 1)'(NUM_JOBS - 4 * NUM_ACC);
  localparam logic [RETRY_W-1:0] RETRY_COUNT_MAX = RETRY_W'(MAX_RETRIES);

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  logic          [    RETRY_W-1:0]                 retry_count;
  logic          [   OFFSET_W-1:0]                 soft_delta;
  logic          [   ERRCNT_W-1:0]                 break_even;
  logic          [   ZCOUNT_W-1:0]                 erased_zeros;
  logic          [RETRY_WORDS-1:0][APB_DATA_W-1:0] retry_table;
  logic          [     ITER_W-1:0]                 max_iter;
  logic          [     ITER_W-1:0]                 stall_limit;
  bound_table_t                                    weight_bound;
  thresh_table_t                                   thresh;
  logic          [           15:0]                 tick_prescale;
  logic          [ DEADLINE_W-1:0]                 deadline_default;
  logic          [ DEADLINE_W-1:0]                 deadline_guard;
  logic          [        JOB_W:0]                 host_limit;
  logic          [        JOB_W:0]                 patrol_cap;
  logic          [            2:0]                 die_credits;

  logic          [ APB_DATA_W-1:0]                 image;
  logic          [ APB_DATA_W-1:0]                 next;
  logic          [    RETRY_W-1:0]                 retry_count_next;

  // ---------------------------------------------------------------------------
  // Register image of the addressed word
  // ---------------------------------------------------------------------------
  always_comb begin
    hit   = 1'b1;
    image = '0;
    case (bus.offset)
      RETRY_COUNT_OFFSET:   image[RETRY_W-1:0] = retry_count;
      SOFT_DELTA_OFFSET:    image[OFFSET_W-1:0] = soft_delta;
      BREAK_EVEN_OFFSET:    image[ERRCNT_W-1:0] = break_even;
      ERASED_ZEROS_OFFSET:  image[ZCOUNT_W-1:0] = erased_zeros;
      BF_LIMITS_OFFSET: begin
        image[ITER_W-1:0]           = max_iter;
        image[BF_STALL_LSB+:ITER_W] = stall_limit;
      end
      TICK_PRESCALE_OFFSET: image[15:0] = tick_prescale;
      DEADLINE_DEF_OFFSET:  image = deadline_default;
      DEADLINE_GRD_OFFSET:  image = deadline_guard;
      TIME_US_OFFSET:       image = time_us;
      HOST_LIMIT_OFFSET:    image[JOB_W:0] = host_limit;
      PATROL_CAP_OFFSET:    image[JOB_W:0] = patrol_cap;
      DIE_CREDITS_OFFSET:   image[2:0] = die_credits;
      default:              hit = 1'b0;
    endcase

    for (int w = 0; w < RETRY_WORDS; w++) begin
      if (bus.offset == RETRY_TABLE_OFFSET + APB_ADDR_W'(unsigned'(4 * w))) begin
        hit   = 1'b1;
        image = retry_table[w];
      end
    end

    for (int b = 0; b < NUM_BOUNDS; b++) begin
      if (bus.offset == BF_BOUND_OFFSET + APB_ADDR_W'(unsigned'(4 * b))) begin
        hit                 = 1'b1;
        image[WEIGHT_W-1:0] = weight_bound[b];
      end
    end

    for (int level = 0; level < BF_LEVELS; level++) begin
      if (bus.offset == BF_THRESH_OFFSET + APB_ADDR_W'(unsigned'(4 * level))) begin
        hit = 1'b1;
        for (int class_index = 0; class_index < BF_DEGREES; class_index++) begin
          image[THRESH_STRIDE*class_index+:THRESH_W] = thresh[level][class_index];
        end
      end
    end
  end

  assign next = merge(image, bus.wdata, bus.wstrb);

  // A retry count above the table length is stored as the table length
  assign retry_count_next = (next[RETRY_W-1:0] > RETRY_COUNT_MAX) ? RETRY_COUNT_MAX :
                                                                    next[RETRY_W-1:0];

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_count      <= RETRY_COUNT_RESET;
      soft_delta       <= SOFT_DELTA_RESET;
      break_even       <= BREAK_EVEN_RESET;
      erased_zeros     <= ERASED_ZEROS_RESET;
      max_iter         <= MAX_ITER_RESET;
      stall_limit      <= STALL_LIMIT_RESET;
      weight_bound     <= BOUND_RESET;
      thresh           <= THRESH_RESET;
      tick_prescale    <= PRESCALE_RESET;
      deadline_default <= DEADLINE_RESET;
      deadline_guard   <= '0;
      host_limit       <= HOST_LIMIT_RESET;
      patrol_cap       <= PATROL_CAP_RESET;
      die_credits      <= DIE_CREDITS_RESET;
      for (int w = 0; w < RETRY_WORDS; w++) begin
        retry_table[w] <= (w % 2 == 0) ? RETRY_LO_RESET : RETRY_HI_RESET;
      end
    end else if (bus.wr) begin
      case (bus.offset)
        RETRY_COUNT_OFFSET:   retry_count <= retry_count_next;
        SOFT_DELTA_OFFSET:    soft_delta <= next[OFFSET_W-1:0];
        BREAK_EVEN_OFFSET:    break_even <= next[ERRCNT_W-1:0];
        ERASED_ZEROS_OFFSET:  erased_zeros <= next[ZCOUNT_W-1:0];
        BF_LIMITS_OFFSET: begin
          max_iter    <= next[ITER_W-1:0];
          stall_limit <= next[BF_STALL_LSB+:ITER_W];
        end
        TICK_PRESCALE_OFFSET: tick_prescale <= next[15:0];
        DEADLINE_DEF_OFFSET:  deadline_default <= next;
        DEADLINE_GRD_OFFSET:  deadline_guard <= next;
        HOST_LIMIT_OFFSET:    host_limit <= next[JOB_W:0];
        PATROL_CAP_OFFSET:    patrol_cap <= next[JOB_W:0];
        DIE_CREDITS_OFFSET:   die_credits <= next[2:0];
        default:              ;
      endcase

      for (int w = 0; w < RETRY_WORDS; w++) begin
        if (bus.offset == RETRY_TABLE_OFFSET + APB_ADDR_W'(unsigned'(4 * w))) begin
          retry_table[w] <= next;
        end
      end

      for (int b = 0; b < NUM_BOUNDS; b++) begin
        if (bus.offset == BF_BOUND_OFFSET + APB_ADDR_W'(unsigned'(4 * b))) begin
          weight_bound[b] <= next[WEIGHT_W-1:0];
        end
      end

      for (int level = 0; level < BF_LEVELS; level++) begin
        if (bus.offset == BF_THRESH_OFFSET + APB_ADDR_W'(unsigned'(4 * level))) begin
          for (int class_index = 0; class_index < BF_DEGREES; class_index++) begin
            thresh[level][class_index] <= next[THRESH_STRIDE*class_index+:THRESH_W];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data and configuration outputs
  // ---------------------------------------------------------------------------
  assign rdata = image;

  assign bf_cfg.max_iter          = max_iter;
  assign bf_cfg.stall_limit       = stall_limit;
  assign bf_cfg.weight_bound      = weight_bound;
  assign bf_cfg.thresh            = thresh;

  assign pre_cfg.erased_zeros     = erased_zeros;

  assign seq_cfg.retry_count      = retry_count;
  assign seq_cfg.retry_offset     = retry_offsets_t'(retry_table);
  assign seq_cfg.soft_delta       = soft_delta;
  assign seq_cfg.break_even       = break_even;
  assign seq_cfg.host_limit       = host_limit;
  assign seq_cfg.patrol_cap       = patrol_cap;
  assign seq_cfg.die_credits      = die_credits;
  assign seq_cfg.tick_prescale    = tick_prescale;
  assign seq_cfg.deadline_default = deadline_default;
  assign seq_cfg.deadline_guard   = deadline_guard;

endmodule
