// =============================================================================
// eu_env_cfg.svh : build sizes and register values in force
// =============================================================================

class eu_env_cfg;

  // ---------------------------------------------------------------------------
  // Build
  // ---------------------------------------------------------------------------
  bit       small_build;
  int       num_jobs;
  int       num_dies;
  int       num_bf;
  int       num_ms;
  int       num_sections;
  int       pool_size       [ eu_pkg::NUM_POOLS];

  // ---------------------------------------------------------------------------
  // Register values (reset values unless a test writes them)
  // ---------------------------------------------------------------------------
  int       erased_zeros;
  int       retry_count;
  int       retry_offset    [eu_pkg::NUM_PTYPES] [eu_pkg::MAX_RETRIES];
  int       soft_delta;
  int       break_even;
  int       llr             [eu_pkg::LLR_TABLES] [eu_pkg::LLR_CODES];
  int       host_limit;
  int       die_credits;
  int       tick_prescale;
  longint   deadline_default;
  longint   deadline_guard;
  longint   table_base;
  int       block_bits;
  int       patrol_cap;
  int       patrol_pages;
  int       num_cursors;
  eu_ref_bf bf;
  eu_ref_ms ms;

  // ---------------------------------------------------------------------------
  // Checking knobs
  // ---------------------------------------------------------------------------
  bit       check_latency                                               = 0;
  int       first_beat_limit                                            = 12;
  int       last_beat_limit                                             = 80;
  int       deadline_slack                                              = 1500;

  function new(bit small_build);
    this.small_build = small_build;
    if (small_build) begin
      num_jobs     = 64;
      num_dies     = 32;
      num_bf       = 1;
      num_ms       = 1;
      num_sections = 2;
      pool_size[0] = 10;
      pool_size[1] = 2;
      pool_size[2] = 4;
      num_cursors  = 2;
    end else begin
      num_jobs     = 256;
      num_dies     = 64;
      num_bf       = 4;
      num_ms       = 2;
      num_sections = 4;
      pool_size[0] = 48;
      pool_size[1] = 8;
      pool_size[2] = 8;
      num_cursors  = 8;
    end
    reset_registers();
  endfunction

  // The mirror follows the block through every reset
  function void reset_registers();
    erased_zeros     = 512;
    retry_count      = 8;
    soft_delta       = 4;
    break_even       = 0;
    host_limit       = small_build ? 60 : 248;  // NUM_JOBS less four for each accumulator
    die_credits      = 2;
    tick_prescale    = 400;
    deadline_default = 100000;
    deadline_guard   = 0;
    table_base       = 0;
    block_bits       = 12;
    patrol_cap       = 8;
    patrol_pages     = 256;
    foreach (retry_offset[ptype, i]) retry_offset[ptype][i] = -4 * (i + 1);
    foreach (llr[t]) eu_ref_llr::reset_table(llr[t]);
    bf = new();
    ms = new();
  endfunction

  // Offset of read `index` of a job (0 is the Hard rung)
  function int read_offset(int ptype, int index);
    return index == 0 ? 0 : retry_offset[ptype][index-1];
  endfunction

  // Table of a soft read: 16 x page type + the record's LLR field
  function int llr_table(int ptype, int llr_field);
    return eu_ref_llr::table_index(ptype, llr_field);
  endfunction

  // Byte address of a block record in the DRAM table
  function longint record_addr(int die, int block);
    longint index = (longint'(die) << block_bits) | (longint'(block) & ((64'd1 << block_bits) - 1));
    return table_base + index * 4;
  endfunction

  function longint cycles_to_us(longint cycles);
    return cycles / tick_prescale;
  endfunction

  function longint us_to_cycles(longint us);
    return us * tick_prescale;
  endfunction
endclass
