// =============================================================================
// eu_stripe.svh : stripe-group table as the registers hold it
// =============================================================================

class eu_stripe_table;

  // ---------------------------------------------------------------------------
  // Register offsets
  // ---------------------------------------------------------------------------
  localparam int STRIPE_BASE   = 'h0A00;
  localparam int STRIPE_STRIDE = 16;
  localparam int REBUILD_STATE = 'h071C;

  // Statistics counters of the rebuild
  localparam int STAT_REBUILD_START = 21;
  localparam int STAT_REBUILT       = 22;
  localparam int STAT_REBUILD_FAIL  = 23;
  localparam int STAT_MEMBER        = 24;

  bit [63:0] members[eu_pkg::NUM_GROUPS];
  int        parity [eu_pkg::NUM_GROUPS];

  function new();
    clear();
  endfunction

  // Every group resets to no members
  function void clear();
    foreach (members[g]) begin
      members[g] = '0;
      parity[g]  = 0;
    end
  endfunction

  function void set(int group, bit [63:0] mask, int parity_die);
    members[group] = mask;
    parity[group]  = parity_die;
  endfunction

  static function bit [63:0] mask_of(int dies[$]);
    bit [63:0] mask = '0;
    foreach (dies[i]) mask[dies[i]] = 1'b1;
    return mask;
  endfunction

  function bit has(int group, int die);
    return members[group][die];
  endfunction

  function int size(int group);
    return $countones(members[group]);
  endfunction

  // Members of a group other than `die`, in increasing die order
  function void others(int group, int die, ref int list[$]);
    list.delete();
    for (int d = 0; d < eu_pkg::MAX_DIES; d++) begin
      if (members[group][d] && d != die) list.push_back(d);
    end
  endfunction

  function int position(int group, int die, int member_die);
    int list[$];
    others(group, die, list);
    foreach (list[i]) if (list[i] == member_die) return i;
    return -1;
  endfunction
endclass
