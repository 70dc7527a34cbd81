// =============================================================================
// eu_bf_search.svh : error patterns by bit-flipping model iterations
// =============================================================================

class eu_bf_search;
  eu_ref_bf bf;
  int       decodes;

  // ---------------------------------------------------------------------------
  // Growth limits
  // ---------------------------------------------------------------------------
  int       start_errors = 80;
  int       start_tries  = 100;
  int       rounds       = 60;
  int       candidates   = 48;
  int       starts       = 8;

  function new(eu_ref_bf bf);
    this.bf = bf;
  endfunction

  // ---------------------------------------------------------------------------
  // Model decode of an error pattern
  // ---------------------------------------------------------------------------
  // A bit-flipping decode depends on the error pattern only, so the pattern is
  // decoded as the hard plane of the all-zero codeword
  function void decode(const ref eu_cw_t flips, output bit ok, output int iterations);
    eu_cw_t decisions;
    int     corrected;
    bf.decode(flips, ok, iterations, corrected, decisions);
    decodes++;
  endfunction

  function bit decodes_in(const ref eu_cw_t flips, input int wanted);
    bit ok;
    int iterations;
    decode(flips, ok, iterations);
    return ok && iterations == wanted;
  endfunction

  // ---------------------------------------------------------------------------
  // Code neighbours
  // ---------------------------------------------------------------------------
  // Bit k of column c sits in check (k - s) mod Z of each row r it touches, and
  // that check covers bit (m + s') mod Z of every other column of row r
  static function void neighbours(int index, ref int found[$]);
    int c = index / Z;
    int k = index % Z;
    found.delete();
    eu_ref_code::build();
    for (int e = 0; e < eu_ref_code::col_degree[c]; e++) begin
      int row = eu_ref_code::col_row[c][e];
      int check = (k - eu_ref_code::col_shift[c][e] + Z) % Z;
      for (int other = 0; other < COLS; other++) begin
        if (other == c) continue;
        for (int f = 0; f < eu_ref_code::col_degree[other]; f++) begin
          if (eu_ref_code::col_row[other][f] == row)
            found.push_back(other * Z + (check + eu_ref_code::col_shift[other][f]) % Z);
        end
      end
    end
  endfunction

  static function bit get(const ref eu_cw_t flips, input int index);
    return flips[index/(2*Z)][index%(2*Z)];
  endfunction

  static function void set(ref eu_cw_t flips, input int index, input bit value);
    flips[index/(2*Z)][index%(2*Z)] = value;
  endfunction

  // Every column rotated by the same amount, which the quasi-cyclic code and
  // the column-wise decoder map onto the same decode
  static function void rotate(const ref eu_cw_t flips, input int amount, ref eu_cw_t rotated);
    foreach (rotated[b]) rotated[b] = '0;
    for (int index = 0; index < N_BITS; index++) begin
      if (get(flips, index)) set(rotated, index - index % Z + (index % Z + amount) % Z, 1'b1);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Growth to a slow decode
  // ---------------------------------------------------------------------------
  // From a random pattern that the model corrects, each round adds one error beside
  // an existing one. The first candidate that still converges in more iterations
  // (at most `wanted`) is kept, or else one that keeps the count, so the pattern
  // can cross a plateau.
  function bit grow(int wanted, ref eu_cw_t flips);
    for (int start = 0; start < starts; start++) begin
      eu_plan plan;
      int     errors[$];
      bit     ok;
      int     taken;
      int     tries = 0;

      do begin
        plan = eu_media::flip_plan(start_errors);
        decode(plan.flips, ok, taken);
        tries++;
      end while (!ok && tries < start_tries);
      if (!ok) continue;
      copy_codeword(flips, plan.flips);
      for (int index = 0; index < N_BITS; index++) if (get(flips, index)) errors.push_back(index);

      for (int round = 0; round < rounds && taken < wanted; round++) begin
        int level = -1;
        int added = -1;
        for (int n = 0; n < candidates && level <= taken; n++) begin
          int     near  [$];
          int     index;
          int     seen;
          eu_cw_t trial;
          neighbours(errors[$urandom_range(errors.size() - 1)], near);
          index = near[$urandom_range(near.size() - 1)];
          if (get(flips, index)) continue;
          copy_codeword(trial, flips);
          set(trial, index, 1'b1);
          decode(trial, ok, seen);
          if (ok && seen <= wanted && seen >= taken && seen > level) begin
            level = seen;
            added = index;
          end
        end
        if (added >= 0) begin
          set(flips, added, 1'b1);
          errors.push_back(added);
          taken = level;
        end
      end
      if (taken == wanted) return 1'b1;
    end
    return 1'b0;
  endfunction
endclass
