// =============================================================================
// eu_test_throughput_bimodal.svh : throughput at one and nine iterations
// =============================================================================

// -----------------------------------------------------------------------------
// Decode throughput with half the codewords at one iteration, half at nine
// -----------------------------------------------------------------------------
class eu_test_throughput_bimodal extends eu_test_throughput;
  localparam int FAST        = 1;
  localparam int SLOW        = 9;
  localparam int FAST_ERRORS = 32;
  localparam int FAST_TRIES  = 200;

  eu_bf_search search;
  eu_plan      slow_bases [$];
  int          wanted     [$];
  bit          slow_first;

  function new(eu_env env);
    super.new(env, "throughput_bimodal");
  endfunction

  // The codewords come in pairs of one fast and one slow pattern in random order,
  // and the warm-up is a whole number of pairs, so the measured codewords average
  // exactly five model iterations
  function void setup();
    int bases = cfg.small_build ? 4 : 8;
    total  = cfg.small_build ? 60 : 200;
    warmup = 2 * (total / 16);
    search = new(cfg.bf);
    for (int n = 0; n < bases; n++) begin
      eu_plan grown = new();
      bit     found = search.grow(SLOW, grown.flips);
      eu_check::check(found, $sformatf("pattern %0d of %0d model iterations grown", n, SLOW));
      if (found) slow_bases.push_back(grown);
    end
    $display("figures: %0d patterns of %0d model iterations grown in %0d model decodes",
             slow_bases.size(), SLOW, search.decodes);
  endfunction

  function eu_plan fast_plan();
    eu_plan plan;
    int     tries = 0;
    bit     found;
    do begin
      plan  = eu_media::flip_plan(FAST_ERRORS);
      found = search.decodes_in(plan.flips, FAST);
      tries++;
    end while (!found && tries < FAST_TRIES);
    eu_check::check(found, $sformatf(
                    "pattern of %0d model iteration found in %0d tries", FAST, tries));
    return plan;
  endfunction

  // A grown pattern with every column rotated by the same random amount. The model
  // decodes it again, so a wrong rotation fails here and not at the design.
  function eu_plan slow_plan();
    eu_plan plan = new();
    int     base;
    int     amount;
    if (slow_bases.size() == 0) return fast_plan();
    base           = $urandom_range(slow_bases.size() - 1);
    amount         = $urandom_range(Z - 1);
    plan.has_flips = 1'b1;
    eu_bf_search::rotate(slow_bases[base].flips, amount, plan.flips);
    eu_check::check(search.decodes_in(plan.flips, SLOW), $sformatf(
                    "pattern %0d rotated by %0d takes %0d model iterations", base, amount, SLOW));
    return plan;
  endfunction

  function eu_plan next_plan(int i);
    bit slow;
    if (i % 2 == 0) slow_first = $urandom_range(1);
    slow = (i % 2 == 0) == slow_first;
    wanted.push_back(slow ? SLOW : FAST);
    chosen += slow ? SLOW : FAST;
    return slow ? slow_plan() : fast_plan();
  endfunction

  function void prepared();
    $display("figures: %0d codewords prepared, %0d at %0d model iteration and %0d at %0d", total,
             total - total / 2, FAST, total / 2, SLOW);
  endfunction

  // ---------------------------------------------------------------------------
  // Model iterations of the planes delivered
  // ---------------------------------------------------------------------------
  task body();
    int     fast = 0;
    int     slow = 0;
    longint sum = 0;

    super.body();
    foreach (jobs[i]) begin
      bit predicted = jobs[i].reads.size() > 0 && jobs[i].reads[0].predicted;
      int taken = predicted ? jobs[i].reads[0].iterations : -1;
      eu_check::check(taken == wanted[i], $sformatf(
                      "%s took %0d model iterations, expected %0d", jobs[i].name(), taken,
                      wanted[i]));
      fast += taken == FAST;
      slow += taken == SLOW;
      sum += predicted ? taken : 0;
    end
    $display("figures: %0d codewords, %0d at %0d model iteration and %0d at %0d, %0.2f on average",
             jobs.size(), fast, FAST, slow, SLOW, jobs.size() > 0 ? real'(sum) / jobs.size() : 0.0);
    eu_check::check(fast == total / 2 && slow == total / 2, $sformatf(
                    "%0d codewords at %0d model iteration and %0d at %0d, %0d of each expected",
                    fast, FAST, slow, SLOW, total / 2));
  endtask
endclass
