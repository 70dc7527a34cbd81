// =============================================================================
// eu_media.svh : programmed pages and the planes each read returns
// =============================================================================

class eu_media;
  eu_env_cfg cfg;
  eu_ref_die die_model;

  eu_page    stored[longint];
  int        ptype_of[longint];
  bit        on_die_model[longint];
  eu_plan    script[longint]       [$];

  function new(eu_env_cfg cfg);
    this.cfg  = cfg;
    die_model = new();
  endfunction

  static function longint key(int die, int block, int page, int cw);
    return {28'd0, die[5:0], block[15:0], page[11:0], cw[1:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Pages
  // ---------------------------------------------------------------------------
  static function void random_host(ref eu_host_t host);
    for (int b = 0; b < eu_pkg::HOST_BEATS; b++) begin
      for (int w = 0; w < 16; w++) host[b][w*32+:32] = $urandom();
    end
    host[64][511:224] = '0;
  endfunction

  static function void random_codeword(ref eu_cw_t cw);
    eu_host_t host;
    random_host(host);
    eu_ref_code::encode(host, cw);
  endfunction

  // Store a codeword; `gaussian` routes its reads through the die model
  function void program_page(int die, int block, int page, int cw, int ptype,
                             const ref eu_cw_t data, input bit gaussian = 0);
    longint k = key(die, block, page, cw);
    stored[k]       = new();
    ptype_of[k]     = ptype;
    on_die_model[k] = gaussian;
    copy_codeword(stored[k].data, data);
    if (gaussian) die_model.program_page(die, block, page, cw, ptype, data);
  endfunction

  // A page that was never written, so every read of it is erased
  function void erase(int die, int block, int page, int cw);
    longint k = key(die, block, page, cw);
    stored.delete(k);
    ptype_of.delete(k);
    on_die_model.delete(k);
  endfunction

  // ---------------------------------------------------------------------------
  // Stripes
  // ---------------------------------------------------------------------------
  // Data members hold random codewords, and the parity member holds the
  // encoding of the XOR of their user data and metadata
  function void program_stripe(int dies[$], int parity_die, int block, int page, int cw,
                               int ptype, bit gaussian = 1);
    eu_host_t sum;
    eu_host_t host;
    eu_cw_t   data;
    foreach (sum[b]) sum[b] = '0;
    foreach (dies[i]) begin
      if (dies[i] == parity_die) continue;
      random_host(host);
      foreach (sum[b]) sum[b] ^= host[b];
      eu_ref_code::encode(host, data);
      program_page(dies[i], block, page, cw, ptype, data, gaussian);
    end
    eu_ref_code::encode(sum, data);
    program_page(parity_die, block, page, cw, ptype, data, gaussian);
  endfunction

  function bit programmed(longint k);
    return stored.exists(k);
  endfunction

  function void add_plan(int die, int block, int page, int cw, eu_plan plan);
    script[key(die, block, page, cw)].push_back(plan);
  endfunction

  function void clear_plans();
    script.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Error patterns
  // ---------------------------------------------------------------------------
  // Flip exactly `count` distinct bits of columns first_col to last_col
  static function void random_flips(ref eu_cw_t flips, input int count, input int first_col = 0,
                                    input int last_col = 144);
    int span = (last_col - first_col + 1) * 256;
    int placed = 0;
    foreach (flips[b]) flips[b] = '0;
    while (placed < count) begin
      int bit_index = first_col * 256 + $urandom_range(span - 1);
      int beat = bit_index / 512;
      int lane = bit_index % 512;
      if (!flips[beat][lane]) begin
        flips[beat][lane] = 1'b1;
        placed++;
      end
    end
  endfunction

  static function eu_plan flip_plan(int count, int first_col = 0, int last_col = 144);
    eu_plan plan = new();
    plan.has_flips = 1'b1;
    random_flips(plan.flips, count, first_col, last_col);
    return plan;
  endfunction

  static function eu_plan data_plan(const ref eu_cw_t data);
    eu_plan plan = new();
    plan.replace = 1'b1;
    copy_codeword(plan.data, data);
    return plan;
  endfunction

  static function eu_plan fault_plan(eu_fault_e fault, int beat = 0, int extra = 0);
    eu_plan plan = new();
    plan.fault       = fault;
    plan.fault_beat  = beat;
    plan.extra_beats = extra;
    return plan;
  endfunction

  // ---------------------------------------------------------------------------
  // Planes of one read
  // ---------------------------------------------------------------------------
  function void fill(eu_read read);
    longint k = key(read.die, read.block, read.page, read.cw);
    int     ptype = ptype_of.exists(k) ? ptype_of[k] : 0;
    bit     gaussian = stored.exists(k) && on_die_model[k];
    eu_plan plan;
    eu_cw_t base;
    eu_cw_t hard;
    eu_cw_t high;
    eu_cw_t low;

    if (script.exists(k) && script[k].size() > 0) begin
      int pick = read.index < script[k].size() ? read.index : script[k].size() - 1;
      plan = script[k][pick];
    end else begin
      plan = new();
    end
    read.plan = plan;

    if (plan.replace) begin
      copy_codeword(base, plan.data);
    end else if (stored.exists(k)) begin
      copy_codeword(base, stored[k].data);
    end else begin
      foreach (base[b]) base[b] = '1;
    end
    base[72][511:256] = '0;

    // Sensings of a die-model page come from the model, others from the plan
    if (gaussian && !plan.replace && read.sensings) begin
      die_model.read_soft(read.die, read.block, read.page, read.cw, ptype, read.offset,
                          read.soft_delta, hard, high, low);
      copy_codeword(read.hard, hard);
      copy_codeword(read.high, high);
      copy_codeword(read.low, low);
    end else if (gaussian && !plan.replace) begin
      die_model.read(read.die, read.block, read.page, read.cw, ptype, read.offset, hard);
      copy_codeword(read.hard, hard);
    end else begin
      copy_codeword(read.hard, base);
    end
    if (plan.has_flips) begin
      foreach (read.hard[b]) read.hard[b] ^= plan.flips[b];
    end
    if (!(gaussian && !plan.replace && read.sensings)) begin
      copy_codeword(read.high, read.hard);
      copy_codeword(read.low, read.hard);
      if (plan.has_soft) begin
        foreach (base[b]) begin
          read.high[b] = base[b] ^ plan.high_flips[b];
          read.low[b]  = base[b] ^ plan.low_flips[b];
        end
      end
    end
    read.hard[72][511:256] = '0;
    read.high[72][511:256] = '0;
    read.low[72][511:256]  = '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Soft planes of scripted reads
  // ---------------------------------------------------------------------------
  // Hard errors the sensings mark as weak, plus `doubtful` correct bits they also
  // mark, so every error has an unreliable code and reliable bits agree
  static function eu_plan soft_plan(int errors, int doubtful);
    eu_plan plan = flip_plan(errors);
    eu_cw_t doubt;
    random_flips(doubt, doubtful);
    plan.has_soft = 1'b1;
    foreach (doubt[b]) begin
      doubt[b] &= ~plan.flips[b];
      plan.high_flips[b] = doubt[b];
      plan.low_flips[b]  = plan.flips[b];
    end
    return plan;
  endfunction

  // A failed sensing plane: `plane` is 1 or 2
  static function eu_plan sensing_fault(eu_plan base, eu_fault_e fault, int plane, int beat = 0);
    eu_plan plan = new base;
    plan.fault       = fault;
    plan.fault_plane = plane;
    plan.fault_beat  = beat;
    return plan;
  endfunction
endclass
