// =============================================================================
// eu_ref_die.svh : NAND die model with Gaussian threshold voltages
// =============================================================================

// Cells of one codeword slice of a wordline, shared by its page types
class eu_die_wordline;
  byte unsigned state     [];
  shortint      vt        [];
  eu_cw_t       data      [4 ];
  bit           programmed[4 ];

  function new();
    state = new[N_BITS];
    vt    = new[N_BITS];
    foreach (programmed[t]) programmed[t] = 1'b0;
  endfunction
endclass

class eu_ref_die;

  // Voltages are held in units of 1/1024 of the state spacing
  localparam int UNIT = 1024;
  localparam real TWO_PI = 6.283185307179586;

  // ---------------------------------------------------------------------------
  // Knobs (state spacing units)
  // ---------------------------------------------------------------------------
  int                    cell_bits;
  int                    states;
  real                   state_mean           [16];
  real                   state_sigma          [16];
  real                   retention;
  real                   dac_step;
  real                   read_noise;

  real                   block_shift[longint];
  eu_die_wordline        cells[longint];
  bit             [63:0] rng;
  bit                    spare_ready;
  real                   spare;

  // ---------------------------------------------------------------------------
  // Set-up
  // ---------------------------------------------------------------------------
  function new(int bits = 3, bit [31:0] seed = 32'd1);
    cell_bits   = bits;
    states      = 1 << cell_bits;
    retention   = 0.0;
    dac_step    = 1.0 / 64.0;
    read_noise  = 0.02;
    rng         = {seed, 32'h9e3779b9} | 64'd1;
    spare_ready = 1'b0;
    set_sigma(0.11, 0.20);
  endfunction

  // The erased state sits half a spacing below zero with its own sigma
  function void set_sigma(real programmed, real erased);
    for (int s = 0; s < 16; s++) begin
      state_mean[s]  = s == 0 ? -0.5 : real'(s);
      state_sigma[s] = s == 0 ? erased : programmed;
    end
  endfunction

  function longint key(int die, int block, int page, int cw);
    return (longint'(die) << 30) | (longint'(block) << 14) | (longint'(page) << 2) | longint'(cw);
  endfunction

  function longint block_key(int die, int block);
    return (longint'(die) << 16) | longint'(block);
  endfunction

  // Downward shift of the top state after retention, spacing units
  function void set_retention(int die, int block, real shift);
    block_shift[block_key(die, block)] = shift;
  endfunction

  function real retention_of(int die, int block);
    longint index = block_key(die, block);
    return block_shift.exists(index) ? block_shift[index] : retention;
  endfunction

  // ---------------------------------------------------------------------------
  // Random numbers (xorshift64*, Box-Muller)
  // ---------------------------------------------------------------------------
  function bit [31:0] next32();
    bit [63:0] product;
    rng     = rng ^ (rng >> 12);
    rng     = rng ^ (rng << 25);
    rng     = rng ^ (rng >> 27);
    product = rng * 64'h2545f4914f6cdd1d;
    return product[63:32];
  endfunction

  function real uniform();
    return (real'(next32()) + 1.0) / 4294967296.0;
  endfunction

  function real gaussian();
    real radius;
    real angle;
    if (spare_ready) begin
      spare_ready = 1'b0;
      return spare;
    end
    radius      = $sqrt(-2.0 * $ln(uniform()));
    angle       = TWO_PI * uniform();
    spare       = radius * $sin(angle);
    spare_ready = 1'b1;
    return radius * $cos(angle);
  endfunction

  // ---------------------------------------------------------------------------
  // Gray mapping
  // ---------------------------------------------------------------------------
  // Page type t reads bit t of the inverted Gray code, so the erased state is all ones
  function int state_of(bit [3:0] page_bits);
    bit [3:0] gray = ~page_bits;
    bit [3:0] binary;
    binary[3] = gray[3];
    for (int i = 2; i >= 0; i--) binary[i] = binary[i+1] ^ gray[i];
    return int'(binary) & (states - 1);
  endfunction

  // Boundaries whose crossing changes the bit of page type ptype
  function void boundaries(int ptype, ref int list[$]);
    list.delete();
    for (int n = 1; n < states; n++) begin
      bit [3:0] change = 4'(n ^ (n >> 1)) ^ 4'((n - 1) ^ ((n - 1) >> 1));
      if (change[ptype]) list.push_back(n);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Program
  // ---------------------------------------------------------------------------
  function eu_die_wordline wordline(int die, int block, int page, int cw);
    longint index = key(die, block, page, cw);
    if (!cells.exists(index)) begin
      eu_die_wordline fresh = new();
      for (int i = 0; i < N_BITS; i++) begin
        fresh.state[i] = 8'd0;
        fresh.vt[i]    = 16'(to_units(state_mean[0] + state_sigma[0] * gaussian()));
      end
      for (int t = 0; t < 4; t++) begin
        for (int b = 0; b < CW_BEATS - 1; b++) fresh.data[t][b] = '1;
        fresh.data[t][CW_BEATS-1] = {{Z{1'b0}}, {Z{1'b1}}};
      end
      cells[index] = fresh;
    end
    return cells[index];
  endfunction

  function int to_units(real volts);
    return $rtoi(volts * UNIT + (volts < 0.0 ? -0.5 : 0.5));
  endfunction

  // Page types not yet programmed on the wordline get random data
  function void program_page(int die, int block, int page, int cw, int ptype,
                             const ref eu_cw_t data);
    eu_die_wordline line = wordline(die, block, page, cw);
    if (!line.programmed[0] && !line.programmed[1] && !line.programmed[2] && !line.programmed[3]) begin
      for (int t = 0; t < cell_bits; t++) begin
        for (int b = 0; b < CW_BEATS; b++) begin
          for (int w = 0; w < 16; w++) line.data[t][b][w*32+:32] = next32();
        end
        line.data[t][CW_BEATS-1][BEAT_W-1:Z] = '0;
      end
    end
    copy_codeword(line.data[ptype], data);
    line.programmed[ptype]                   = 1'b1;
    line.data[ptype][CW_BEATS-1][BEAT_W-1:Z] = '0;

    for (int i = 0; i < N_BITS; i++) begin
      bit [3:0] page_bits = '1;
      int       s;
      for (int t = 0; t < cell_bits; t++) page_bits[t] = line.data[t][i/BEAT_W][i%BEAT_W];
      s             = state_of(page_bits);
      line.state[i] = 8'(s);
      line.vt[i]    = 16'(to_units(state_mean[s] + state_sigma[s] * gaussian()));
    end
  endfunction

  function bit is_programmed(int die, int block, int page, int cw, int ptype);
    longint index = key(die, block, page, cw);
    return cells.exists(index) && cells[index].programmed[ptype];
  endfunction

  // What the page type holds: the programmed codeword, or all ones when erased
  function void stored(int die, int block, int page, int cw, int ptype, output eu_cw_t data);
    eu_die_wordline line = wordline(die, block, page, cw);
    copy_codeword(data, line.data[ptype]);
  endfunction

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  function void sense(eu_die_wordline line, int die, int block, int ptype, int offset,
                      output eu_cw_t plane);
    int list[$];
    int level[$];
    int drop[16];
    real shift = retention_of(die, block);

    boundaries(ptype, list);
    foreach (list[n]) begin
      level.push_back(to_units(real'(list[n]) - 0.5 + real'(offset) * dac_step));
    end
    for (int s = 0; s < 16; s++) drop[s] = to_units(shift * real'(s) / real'(states - 1));

    for (int b = 0; b < CW_BEATS; b++) plane[b] = '0;
    for (int i = 0; i < N_BITS; i++) begin
      int vt = int'(line.vt[i]) - drop[int'(line.state[i])];
      bit value = 1'b1;
      if (read_noise != 0.0) vt += to_units(read_noise * gaussian());
      foreach (level[n]) if (vt > level[n]) value = ~value;
      plane[i/BEAT_W][i%BEAT_W] = value;
    end
  endfunction

  function void read(int die, int block, int page, int cw, int ptype, int offset,
                     output eu_cw_t hard);
    eu_die_wordline line = wordline(die, block, page, cw);
    sense(line, die, block, ptype, offset, hard);
  endfunction

  function void read_soft(int die, int block, int page, int cw, int ptype, int offset, int delta,
                          output eu_cw_t hard, output eu_cw_t hi, output eu_cw_t lo);
    eu_die_wordline line = wordline(die, block, page, cw);
    sense(line, die, block, ptype, offset, hard);
    sense(line, die, block, ptype, offset + delta, hi);
    sense(line, die, block, ptype, offset - delta, lo);
  endfunction

  // Bits of a read that differ from what the page type holds
  function int errors(int die, int block, int page, int cw, int ptype, const ref eu_cw_t plane);
    eu_die_wordline line = wordline(die, block, page, cw);
    int count = 0;
    for (int b = 0; b < CW_BEATS - 1; b++) count += $countones(plane[b] ^ line.data[ptype][b]);
    count += $countones(plane[CW_BEATS-1][Z-1:0] ^ line.data[ptype][CW_BEATS-1][Z-1:0]);
    return count;
  endfunction

endclass
