==========================
Eupheme-LDPC Design Review
==========================

1 Findings
----------

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and a recomputation of the budgets. Each finding below
was shown with a failing case or with arithmetic, and the architecture was
changed to fix it. The last column names the test or run that covers the fix,
or says that none exists yet.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - With ingress writes winning the slot banks, gaps in input TVALID put the
       clean reader behind the writer, so the last clean beat left near cycle
       97 at 75 % input and near 140 at 50 %, against a target of 80.
     - High
     - Reads win the banks (clean port, then bulk port). Ingress writes wait
       in a two-beat queue for each bank, and a plane is readable only when
       all its beats are in the banks.
     - ``top_large_bypass_latency`` and ``top_small_bypass_latency`` (bursty,
       every-other-cycle and random TVALID while decoders load)
   * - R2
     - Decoder status went to the sequencer while the output unit built the
       completion, so TUSER lacked iteration and corrected counts, and the
       record was updated on decoder success before the CRC guard could fail.
     - High
     - Each decoder sends a header before its beats to ``eu_out``, which
       returns exactly one outcome per decode. ``eu_seq`` acts only on it.
     - ``top_*_zero_syndrome`` (a zero-syndrome error pattern fails the
       guard and moves the job to its next rung), ``top_*_record_guard`` (the
       record's best offset is unchanged after guard failures), and the status
       checks of every decoded completion in every top-level test
   * - R3
     - The error count rose once per job with a first read that was not clean,
       so healthy blocks crossed the threshold after a few reads.
     - High
     - The count is the number of pages with errors found by the last complete
       patrol pass, written with the detected flag. Host reads never change
       it.
     - ``top_*_patrol_count`` (one bad page counts once, and host reads of it
       during and after the pass leave the count) and
       ``top_*_patrol_threshold`` (the first read after the pass starts with
       sensings)
   * - R4
     - A patrol read of a block over the threshold took the Hard rung with two
       sensings, so a host read waited behind three sensings.
     - High
     - Patrol reads are always one hard sensing at offset 0.
     - ``top_*_patrol_preempt`` (host reads of an over-threshold block arriving
       during a patrol sensing wait behind that one sensing), the descriptor
       checks of the patrol model in every run, and ``top_*_deadline_bound``
       (the longest wait behind patrol under random traffic)
   * - R5
     - A deadline freed a job entry that a queue still referenced, and the
       stale work later ran under the entry's next owner.
     - Critical
     - An expired job is marked ended, every structure discards ended jobs
       when it reaches them, and the entry is freed only when nothing
       references the job.
     - ``top_*_deadline`` (expiry in each waiting place, then reuse),
       ``top_*_deadline_blocked`` (expiry of queued jobs while the channel
       holds ``desc_ready`` low) and ``ms_unit`` (jobs ended during an
       ``eu_ms`` decode, during their load and before it)
   * - R6
     - Soft reads reserved a soft slot at descriptor issue, blocking the die
       queue and capping soft reads near 160 k a second.
     - High
     - Slots are bound at transfer time through per-pool transfer credits.
     - The idle check that ends every top-level test (slot credits back to
       the pool sizes), the credit assertions of ``eu_ingress``, and
       ``top_*_soft_rate`` (300 reads with sensings spread over every die
       against 8 soft slots, 120 against 2 on the small build, at the
       input-bound rate). Host reads on other dies issuing beside them are
       not checked by a test of their own
   * - R7
     - With a zero initial value the CRC was linear, so a codeword plus a
       valid codeword, and an all-zero read, passed both CRCs.
     - Critical
     - Initial value 0xFFFF, and a rebuilt codeword of an odd stripe size (an
       even number of members XORed) gets K in both CRC fields.
     - ``top_*_zero_syndrome`` (codeword-equal error pattern),
       ``top_*_all_zero`` and ``model_selftest``. The rebuild cases are
       ``top_*_rebuild_odd`` (stripes of five and three, K applied) and
       ``top_*_rebuild_even`` (stripes of four and eight, no K)
   * - R8
     - Min-sum forwarding looked one layer back, but layer l + 2 starts reading
       while layer l still has writes pending.
     - High
     - A pending-write scoreboard over all 145 columns forwards or stalls
       against every write in flight.
     - ``ms_unit`` (``eu_ms`` bit-exact against the model, with codewords
       whose errors sit in columns shared two layers back), the pending-write
       assertion of the ``eu_ms`` checker in every run, and the soft tests at
       the top level
   * - R9
     - Two 512-bit bit-flipping buffers could not form the corrected-bit
       count, and decode, unload and the next load needed three buffers.
     - High
     - Buffers of 73 words of 1,024 bits (decision and changed bit), the next
       load into the idle buffer after its unload.
     - ``bf_array`` and ``bf_array_single`` (bit-exact against the model with
       flips and flips back, corrected bits and iterations, unloads stalled by
       random backpressure, and the cycles a codeword)

   * - R10
     - An eight-member stripe with two members still erased: counted as
       arrivals with no data, the XOR of five valid codewords passed both CRCs
       and unrelated data left as good. Not counted, the accumulator waited
       until the deadline.
     - Critical
     - An erased member is a failed member. It aborts the rebuild, and the
       job completes as uncorrectable once the members in flight have drained.
     - ``top_*_rebuild_erased1`` and ``top_*_rebuild_erased2`` (one and two
       erased members in stripes of four, five and eight)
   * - R11
     - A rebuilding job ended by its deadline with members in flight, its
       accumulator went to a second rebuild, and the late members made that
       rebuild look complete with wrong data that passed the guard.
     - Critical
     - Members carry their parent's job number and enter the accumulator only
       while that parent owns it. An ended parent marks its members ended,
       and the accumulator is returned only when every member has drained.
     - ``top_*_rebuild_deadline_reuse`` (two members held at the channel past
       the parent's deadline, the next rebuild waiting for the accumulator)
   * - R12
     - A read with sensings had only its hard-plane outcome, so eu_ms could
       start on absent planes, and a sensing error during the eu_bf decode
       moved the job on before the late eu_bf failure, which was then taken
       as the next rung's outcome.
     - High
     - ``eu_ingress`` reports planes delivered with a failure flag, and the
       step ends only when that event and any eu_bf outcome are both in.
     - ``top_*_sensing_error`` and ``top_*_soft_timing`` (eu_bf ending before
       and after the last sensing, long sensing delays), and the step
       assertions of the ``eu_seq`` checker
   * - R13
     - With the host accepting fewer beats than clean traffic offers, clean
       completions won every beat and decoded and status completions starved
       past their deadlines.
     - High
     - When a clean completion ends while another waits and an other
       completion has been waiting, the oldest other completion is sent whole
       first.
     - ``out_smoke`` (90 % host acceptance, the longest wait of an other
       completion bounded) and the wait-bound assertion of the ``eu_out``
       checker in every run, and ``top_*_backpressure`` (90 % host
       acceptance with clean, decodable and heavy jobs, every clean and
       decodable job completed as the model predicts before its deadline,
       and every heavy job uncorrectable before its deadline or ended by
       it)
   * - R14
     - One soft credit taken at the first transfer held a soft slot while the
       die sensed twice more, capping reads over the threshold near 160 k a
       second.
     - High
     - The die performs every sensing before the transfer, and the sequencer
       then spends one soft credit and delivers the three planes back to back.
     - ``top_*_soft_rate`` (realistic sensing delays, codewords a second
       printed) and the plane-order checker of the testbench on the read-data
       port
   * - R15
     - A job whose descriptor was held on ``desc_*`` by a stalled channel got
       its deadline completion only after the channel took the descriptor.
     - High
     - The deadline completion never waits for a resource of the job. The
       descriptor leaves when the channel takes it, its planes are drained,
       and only then is the entry freed.
     - ``top_*_deadline_blocked`` and ``top_*_table_full``
   * - R16
     - The deadline sweep ran only in cycles that no other event took, so a
       steady stream of events held it off and no bound followed.
     - Medium
     - The sweep takes the job table at least once in every four cycles, so a
       full pass takes at most 4 x NUM_JOBS cycles.
     - The sweep-interval assertion of the ``eu_seq`` checker in every run,
       the ``seq_sweep`` proof of ``make formal``, and ``top_*_deadline`` and
       ``top_*_random_s1`` under traffic
   * - R17
     - At sigma 0.476 the floating reference failed 47 of 2,000 codewords and
       the offset min-sum model 552, at 0.478 118 against 978, where at most
       twice is allowed. Unquantised offset min-sum was still about five
       times worse, so no table or offset setting could close the gap.
     - High
     - The check node was redesigned after screening in the NumPy port. It
       forms a log-sum of table weights in half-bit steps, leaves out the own
       weight of the two least inputs, and rebuilds the posterior from the
       8-bit extrinsic value (functional specification, section 7.2).
     - ``make accuracy`` with the layers in the most-shared order, on the
       seeds of R28: ratio 1.90 at sigma 0.476 (met) and 2.21 at 0.478
       (missed and listed). ``ms_unit`` bit-exact against the model in
       ``make test``, with a longer run of the same bench in ``make
       test-ms_unit_long`` outside it, and ``accuracy_check`` (model against
       the port)
   * - R18
     - ``eu_ms`` missed 400 MHz by 1,877.7 ps, because the schedule lookup,
       the pending check and the issue decision drove a 91-load enable and
       address net in one cycle. Reads of a pending column only stalled.
     - High
     - The schedule entry is held a cycle ahead, the scoreboard lookup is
       registered, so the issue decision uses registers only, every macro
       enable and address has a register of its own, and a read takes a
       posterior from the write pipeline when it exists.
     - ``make synth UNIT=eu_ms`` (+110.8 ps) and ``make timing UNIT=eu_ms``
       (+1,364.3 ps buffered, without wire delay) on the design with the
       log-sum check node in lane modules (``make synth UNIT=eu_ms_check``,
       +384.1 ps since the magnitudes are registered in the lane; the
       ``make synth UNIT=eu_ms`` figure predates that change), and ``ms_unit`` with the stalls and forwarded reads of
       every 1, 5 and 20-iteration decode compared with the generator
   * - R19
     - The read-port grants of ``eu_ingress`` failed their own path group by
       609 to 847 ps and chained at the top into their readers. ``eu_rec``,
       ``eu_rec_arb`` and ``eu_patrol`` kept input-to-output paths, so the
       clock of the block was unknown.
     - High
     - A patrol request is never withdrawn, and ``eu_seq`` refuses one for a
       busy die at the handshake. Each slot-store read port takes requests
       into a two-entry skid slice whose registered ready is the grant, and
       ``eu_bulk_share`` slices each client and registers the returned data,
       with the readers taking data in request order. The record ports of
       ``eu_rec`` and the clients of ``eu_rec_arb`` end in order-keeping
       slice pairs, ``eu_rec_arb`` registers its request and responses, and
       the context pulse of ``eu_seq`` no longer depends on ``desc_ready``.
     - ``make pnr UNIT=eu_patrol`` passes with no input-to-output path, and
       ``patrol_unit`` checks the held request. ``make synth`` of
       ``eu_ingress`` (+370.9 ps), ``eu_xor`` (+492.9 ps), ``eu_rec``
       (+421.4 ps), ``eu_rec_arb`` (+691.2 ps) and ``eu_seq`` (+44.2 ps) with
       no input-to-output pair on the sources of commit 6a1ac86 (functional
       specification, section 13.2), the ``bulk_share``, ``slice_pair`` and
       ``rec_arb`` proofs, and ``rec_unit`` with the order of every take
       from a slice checked. ``make synth UNIT=eu_top_large`` (+57.4 ps,
       worst path between units +1,270.4 ps) and ``make synth
       UNIT=eu_top_small`` (+154.3 ps, +1,401.1 ps) with no failing
       endpoint on the RTL of commit 6a1ac86 (functional specification,
       section 13.6)
   * - R20
     - ``eu_rec`` missed by 160.2 ps on the acceptance decision, which drove
       the tag and record array addresses through a 17-load net.
     - Medium
     - The array address comes from the first pipeline register, and the
       pipeline Murphi model was changed to the four-stage hold rule first.
     - ``make synth UNIT=eu_rec`` (+201.5 ps, with the record port slices of
       R19), ``make model`` (no error in
       either model, and a counterexample when either hold is removed), and
       the hold sweeps of ``rec_unit`` and ``rec_unit_small``
   * - R21
     - No top-level test ran on the ASAP7 macro models, whose read data is
       defined only in the cycle after a read, so a reader that relied on a
       held RAM output would reach silicon.
     - High
     - Every consumer takes RAM read data in the cycle after the read or
       reads again.
     - The macro-model builds of ``make test``, which start from random
       initial state: ``top_*_macro_rebuild_odd``, ``top_*_macro_soft`` and
       ``top_*_xinit_s1`` (smoke and random) on both builds, and
       ``top_large_xinit_s2``. No reader failed on them
   * - R22
     - ``eu_patrol`` did not reset its cursor fields, so control state relied
       on initial values, and the gate-level X start covered only an empty
       pass.
     - Medium
     - Every cursor, result and record request field is reset.
     - ``make gate UNIT=eu_patrol`` on the routed netlist from X, with a pass
       over three blocks running, and the random-initial-state top tests
   * - R23
     - With forwarding, a column shared by layers l - 2, l - 1 and l + 1 has
       two writes owed after l - 1 forwards from l - 2. A single pending bit
       cleared by the older write let l + 1 read a stale RAM value.
     - High
     - The scoreboard keeps a count of owed writes and the layer of the
       newest reader of each column, a read forwards only the newest write,
       and a read of the column issued the cycle before stalls.
     - The shared-columns case of ``ms_unit`` (14 columns in three layers in
       a row), and the ``eu_ms`` checker assertions on every read value, on
       every forwarded value against the RAM once the write lands, and on
       the owed count
   * - R24
     - A deeper write pipeline could let writes of iteration i + 1 land
       before the zero test of iteration i, so a decode that stopped held
       bits the model never wrote.
     - High
     - The first write of an iteration waits for the last zero test, and a
       decode ends only with no write in flight and the scoreboard clear.
     - The decode-end assertions of the ``eu_ms`` checker, and the early-stop,
       limit and ended-job cases of ``ms_unit``, which fails when a kind of
       decode end is missing
   * - R25
     - An ``eu_bf`` buffer reloaded only after its unload and turned round in
       about 138 cycles, so a mix of one- and nine-iteration codewords would
       run at about 0.96 M codewords a second on the small build.
     - Medium
     - The next load of a buffer follows its unload word by word and never
       overtakes it.
     - The bimodal case of ``bf_array_single`` (345.3 cycles a codeword
       against 400 in the small build) and the load-after-read assertion of
       the ``eu_bf`` checker. ``top_large_throughput_bimodal`` (4.249 M
       codewords a second against 3.5 M) and ``top_small_throughput_bimodal``
       (1.078 M against 1 M), with half the codewords corrected in nine model
       iterations and unloaded whole
   * - R26
     - Registers added on cross-unit links would eat the bypass margin, and a
       ready taken from a plain register would hand ``eu_rec`` a lookup in
       the cycle its MSHRs fill.
     - High
     - Links get register slices with full-rate handshakes and ready from a
       flop, credit links a delayed credit, and the clean-port read may start
       from the last bank write with the verdict gating the output.
     - One stage is added on the clean path, at the read-port slice of the
       store, and the first clean beat leaves at cycle 11 of 12 and the last
       at 75 of 80 in ``make test-top_large_bypass_latency`` and ``make
       test-top_small_bypass_latency``, so the clean read still starts after
       the verdict. The record links use ``eu_slice_pair`` (skid buffers with
       ready from a flop, proved by ``slice_pair``), so ``eu_rec`` keeps its
       acceptance on the MSHR and waiter counts
   * - R27
     - The first layout scope left the decoders and the lane datapaths
       unlaid.
     - High
     - Every unit is laid out, whole, at a reduced lane count or by its
       engines.
     - Not complete. ``make pnr`` has passed for ``eu_patrol``,
       ``eu_rec_arb``, ``eu_ms_unload`` (whole at Z = 256) and ``eu_xor``
       whole, for ``eu_precheck`` at Z = 64 and for ``eu_llr`` at Z = 128
       (README, Place and Route).
       The reduced sizes of the lane units are chosen from ``make synth
       UNIT=<unit> LAYOUT_Z=<z>`` (R29, R38). ``eu_bf`` at Z = 32 and
       ``eu_ms_syn`` at Z = 64 meet at global route without a finished
       detailed route, ``eu_ms_write`` fails at global route on its paths
       from input to output, and ``eu_seq`` at 64 jobs was brought within the
       reach of one run (46,192 cells) by placing three arrays in macros
       (functional specification, sections 13.7 and 13.8). The other units
       have not been laid out
   * - R28
     - The check-node rule was chosen by screening on the 2,000 codewords of
       sigma 0.476 that ``make accuracy`` then measured, so its ratio of 1.81
       was biased low.
     - High
     - Screening draws from a seed of its own (500). Each measured rule has
       a seed of its own for each point, fixed in ``dv/accuracy/accuracy.mk``
       before its run and never used for another rule. The layers in row
       order were measured on seeds 101 and 102, and the most-shared order
       that the schedule now holds on 103 and 104.
     - ``make accuracy`` on seeds 103 and 104: 91 against 48 frame errors at
       sigma 0.476 (ratio 1.90, met) and 241 against 109 at 0.478 (ratio
       2.21, missed and listed in the verification plan, section 5). The
       row order on seeds 101 and 102 and the biased figures of seeds 1 and
       2 are kept in the measurement log (verification plan, section 3.3.1)
   * - R29
     - Z and the beat width were literals, so no lane datapath could be laid
       out at a reduced size, and the stated 35,000-cell reach left out units
       that fit one run.
     - High
     - Z is the one size constant, and the beat width, lane counts and field
       widths follow it. ``EU_LAYOUT_Z`` (make variable ``LAYOUT_Z``) picks a
       reduced Z and its generated layout table. The reach is 60,000 cells
       after synthesis.
     - ``make code-check`` on every table, ``make lint-unit`` at the reduced
       sizes, and the cell counts of ``make synth UNIT=<unit> LAYOUT_Z=<z>``
       (functional specification, section 13.7). Of the reduced sizes
       ``make pnr UNIT=eu_precheck LAYOUT_Z=64`` and ``make pnr UNIT=eu_llr
       LAYOUT_Z=128`` pass, and eu_ingress at Z = 64 places every cell but
       fails setup after clock tree synthesis
   * - R30
     - No synthesized netlist had run a top-level test, and nothing showed
       that the block leaves reset from X with its control outputs known.
     - High
     - ``make gate UNIT=eu_top_small`` runs the whole netlist of the small
       build in Icarus on the replay bench of R42, which replays the
       ``gate_ladder`` test (register setup, a clean codeword, a bit-flipping
       correction and a Soft-rung min-sum correction), once from seeded flop
       values against the model's outputs and once from X with every control
       output checked after reset.
     - ``make gate-top-data UNIT=eu_top_small`` and ``make gate-top-x
       UNIT=eu_top_small`` pass (R42, and verification plan, section 3.6.1).
       The runs simulate no delay and carry no bound checker, the X run
       covers the register setup and the clean codeword only, and the large
       build has not run at gate level
   * - R31
     - Nine cover points of the test plan had no cover property, so ``make
       coverage`` could not fail on them.
     - Medium
     - Each point has a cover property in the bound checker that sees its
       signal. The rebuild K point is split into ``c_rebuild_k`` and
       ``c_rebuild_no_k``.
     - ``make coverage``. Eight points were reached by their named tests on
       the large build, and ``c_reset_rungs`` by ``reset_every_rung`` on both
       builds, so ``dv/coverage/known_gaps.txt`` lists no gap
   * - R32
     - ``eu_bf_array`` repeated the owner lock, request mux and return queue
       of ``eu_bulk_share``, and one read-request struct was declared twice.
     - Low
     - ``eu_bulk_core`` holds the lock, mux and return queue with its own
       checker. ``eu_bulk_share`` is the client slices around it, and
       ``eu_bf_array`` uses it directly. ``eu_slot_req_t`` is in ``eu_pkg``.
     - ``bf_array_single`` (identical output), ``llr_smoke``, ``xor_unit``,
       ``ingress_smoke``, ``out_smoke``, the ``bulk_share`` proof, and mutant
       m28 of ``eu_bulk_core``, which ``llr_smoke`` kills
   * - R33
     - ``tb_xor`` and ``tb_bf_array`` accept a slot read beat returned a
       cycle late.
     - Medium
     - A late beat at the return register of either unit fails its bound
       checker, and a beat taken late fails the bench data checks. Both
       benches also check the return cycle at the ports. ``tb_bf_array``
       requires every beat returned at the array port to reach one eu_bf
       instance a cycle later with its data. ``tb_xor`` requires every fall
       of ``member_beat.ready`` to follow a slot beat returned at the eu_xor
       port beside a member beat taken, and every store beat to reach one
       client of ``eu_bulk_share`` a cycle later (faults applied to a copy,
       verification plan, section 3.1).
     - ``xor_unit``, ``xor_unit_small``, ``bf_array_single`` and
       ``bf_array``. A one-cycle delay of the returned valid and data at the
       input of either unit fails both tests of its bench. The same delay at
       the input of ``eu_llr`` fails the LLR beat cycle check of
       ``llr_smoke``
   * - R34
     - The ``rec_arb`` proof had lost its property on the count of answers
       owed, which was undecided past ten minutes.
     - Medium
     - A full proof by k-induction at depth 2 with a strengthening invariant
       (the owed count equals the server count plus the answered requests
       held in the slices and registers), with the room rule asserted in
       ``eu_rec_arb_chk``.
     - ``make formal`` (``rec_arb_owed``, proved in seconds) and
       ``rec_arb_unit``
   * - R35
     - A record head waits for a whole walk although its own set is free
       when the other slice holds a flush waiting for that walk.
     - Low
     - Measured. The wait is bounded by one walk, so no change was made.
     - The ``walk_wait`` case of ``rec_unit`` (527 cycles against a 530-cycle
       walk) and ``rec_unit_small`` (143 against 146). Listed
   * - R36
     - The assembled-top script was about 1,000 lines.
     - Low
     - ``syn/top.py`` (468 lines) keeps planning, unit synthesis in
       parallel, reuse by stamp, linking, the checks of ``syn/top.tcl`` and
       the summary, and its stamp covers ``syn/unit.sh`` and ``syn/flow.sh``.
     - ``make synth UNIT=eu_top_small`` on the cut script gave the same
       figures as the earlier script with the eu_ms netlist from before the
       registered magnitudes of the check-node lane (+110.8 ps worst slack,
       +1,412.0 ps worst between units, no failing endpoint). Each failure
       check was shown on a deliberate case. On the RTL of commit 9801ed4
       the cut script times the large build at +34.4 ps and the small build
       at +154.3 ps with no failing endpoint (functional specification,
       section 13.6)
   * - R37
     - Release did not ask for the full-size design to meet timing, so a
       path that closes only at a reduced Z could ship listed as a miss.
     - High
     - Release needs ``make synth`` of both builds with no negative setup
       slack, and a failing full-size path is fixed in the RTL.
     - On the RTL of commit 6a1ac86, which has the lane group copies of
       R48 and the registered hand-over of R49, ``make synth
       UNIT=eu_top_large`` meets at +57.4 ps (``req_valid`` port, 0 failing
       endpoints) and ``make synth UNIT=eu_top_small`` at +154.3 ps
       (``enc_in_tvalid`` port, 0 failing endpoints) (functional
       specification, section 13.6)
   * - R38
     - At Z = 64 neither ``eu_bf`` nor ``eu_ms`` fits one layout run.
     - Medium
     - ``eu_bf`` at Z = 32, ``eu_ms`` by its engines, from measured counts.
     - ``make synth``: ``eu_bf`` 42,971 cells at Z = 32 and 87,761 at 64,
       ``eu_ms`` 84,188 cells whole at Z = 8, so by engines: ``eu_ms_read``
       52,295 at Z = 16 (+412.7 ps), ``eu_ms_syn`` and
       ``eu_ms_write`` at Z = 64, and ``eu_ms_unload`` whole at Z = 256
       (15,635 cells). ``make pnr UNIT=eu_ms_unload`` passes (README, Place
       and Route), and the other engines have not been laid out
   * - R39
     - Units synthesized once for the large build give a small-build top of
       mismatched ports or a hybrid.
     - Medium
     - Each unit is synthesized once for every parameter set a build gives
       it, and ``dv/gate/top_gate.py`` refuses a netlist whose parameters or
       sources differ from the tree's.
     - ``make gate UNIT=eu_top_small`` passes both runs on the netlists that
       ``make synth UNIT=eu_top_small`` made for the small build's own
       parameters (R42)
   * - R40
     - The first clean beat leaves at cycle 11 of 12, so one more stage on
       the grant or verdict link breaks the bypass target.
     - Medium
     - A stage on the clean path needs the budget of the specification
       reworked first.
     - ``top_large_bypass_latency`` and ``top_small_bypass_latency`` in
       every ``make test``. No layout fix has changed the clean path
   * - R41
     - A fixed measurement seed still chooses between rules if several rules
       are measured on it.
     - Medium
     - Every measurement is kept with its rule, seed and result, and a rule
       adopted after screening gets seeds of its own.
     - The measurement log of the verification plan (section 3.3.1)
   * - R42
     - A Verilator build of the eu_bf netlist (350,297 cells) inside the RTL
       top was still elaborating after 32 minutes, and the whole small build
       is about 2.3 million cells, so the class testbench cannot be the only
       way to run a top-level test at gate level.
     - High
     - The assembled full-size netlist of the small build runs a directed
       replay bench in Icarus, from a case file that a class-testbench run at
       RTL writes with its stimulus and the model's expected outputs. The
       bench runs once from random flop values for the data and once from X
       for the control outputs.
     - ``make gate UNIT=eu_top_small``, both runs pass in Icarus on the
       2,318,518-cell netlist (17,735 checks from seeded values, 2,733 from
       X). The first X run found the host last flag of eu_out unknown after
       reset, and a unit run from X the die credit counts of eu_seq, and both
       were fixed in the RTL. The data run used the eu_out netlist from
       before that fix
   * - R43
     - The reset test resets with jobs in the Hard and Retry rungs only, so a
       reset during an ``eu_ms`` decode, with an ``eu_xor`` accumulator part
       filled, during a patrol sensing or with a record write-back in flight
       has never run.
     - High
     - A top-level test in both builds resets with jobs in every rung, then
       checks that every job accepted after the reset completes exactly once
       and that slots and credits are restored.
     - ``top_large_reset_every_rung`` and ``top_small_reset_every_rung``
       pass, each reaching ``c_reset_rungs`` once. No RTL fault was found
   * - R44
     - A one-cycle delay inside ``eu_bf`` between a returned read beat and its
       decode passes the unit bench, because no check counts the cycles of a
       decode.
     - Medium
     - The ``eu_bf`` bench checks the cycles of every decode exactly against
       the figure of the functional specification.
     - The decode-cycle check of the ``eu_bf`` bench in ``make
       test-bf_array`` and ``make test-bf_array_single`` (functional
       specification, section 6.7). The delay planted on a copy fails both
       (verification plan, section 3.1). The figures of section 6.7 were read
       off the design, which is a listed known issue
   * - R45
     - Five generated layout code tables of about 2,400 lines each are
       committed beside the code table, and one of them (Z = 8) is used by no
       run.
     - Low
     - A layout table is generated into the build folder whenever a make
       target is given a reduced Z, and only the full-size table is
       committed.
     - ``make lint-unit UNIT=eu_bf LAYOUT_Z=32``, ``make lint-unit
       UNIT=eu_precheck LAYOUT_Z=64`` and ``make synth UNIT=eu_precheck
       LAYOUT_Z=64`` pass from a clean clone, and ``make code-check``
       generates and checks every layout size. ``make pnr UNIT=eu_precheck
       LAYOUT_Z=64`` and ``make pnr UNIT=eu_llr LAYOUT_Z=128`` pass (R29)
   * - R46
     - The detailed route of ``eu_xor`` was stopped out of memory at 15.6 GB
       while top-level bench builds shared the machine, so no unit beyond
       ``eu_patrol`` and ``eu_rec_arb`` has a layout.
     - High
     - Layouts run back to back in one background queue, and no other job
       above a few GB runs while a detailed route is in progress.
     - ``make pnr`` of every unit at its stated size (README, Place and
       Route). Not complete. The detailed route of ``eu_xor`` finished at a
       16.0 GB peak with every other job of the machine held below the
       memory it left, and ``eu_xor``, ``eu_precheck`` at Z = 64,
       ``eu_llr`` at Z = 128 and ``eu_ms_unload`` pass
   * - R47
     - The README was 467 lines and carried the history of runs (results lost
       to a second make, machine load, stopped runs) beside the figures,
       where a short README is required.
     - Low
     - A short README with the block diagram, features, measured results
       with their make targets, use and known issues. The implementation
       figures go to a numbered section of the functional specification,
       which states what was run and its result.
     - The README is 219 lines and holds the block diagram, features,
       builds, use, measured results, the layout table and the known issues,
       and the implementation figures are in section 13 of the functional
       specification. The reading at release has not been done
   * - R48
     - Moving the magnitude mapping ahead of the stage-5 register of the
       check-node lanes left one register of ``eu_ms_read`` (the stage-5
       load) driving the hold registers of all 256 lanes, 7,173 endpoints,
       and the assembled small build failed at -2,200.2 ps.
     - High
     - Every field that the read stages give every lane (stage-1 position
       and zero-message flag, stage-4 term fields, stage-5 load) is a kept
       register for each group of 16 lanes, loaded from the stage of the
       register it stands for, and eu_ms loads one offset register for each
       group (functional specification, section 13.5).
     - ``make test-ms_unit`` (bit-exact, 3,043 and 11,242 cycles as before)
       with checker assertions that every copy equals its field.
       On the RTL of commit 6a1ac86 ``make synth UNIT=eu_top_small`` meets
       at +154.3 ps and ``make synth UNIT=eu_top_large`` at +57.4 ps, each
       with no failing endpoint, and the worst path inside eu_ms meets by
       +493.2 ps (functional specification, section 13.6)
   * - R49
     - ``eu_ms_write`` took its token and release inputs to its layer-done
       and message-read outputs in one cycle, so its engine layout gave
       those paths both 1,500 ps budgets and failed at -728.5 ps at global
       route.
     - High
     - The read engine gives the hand-over a cycle early (``token_next``)
       and eu_ms gives the release a cycle early (``release_next``), and
       ``eu_ms_write`` holds both flops, so the engine has no path from an
       input to an output and every cycle count is unchanged (functional
       specification, sections 7.4 and 13.8).
     - ``make test-ms_unit`` (3,043 and 11,242 cycles), ``SYNTH_MEMORY_MAX_BITS=8704
       make synth UNIT=eu_ms_write LAYOUT_Z=64`` (46,032 cells, +130.9 ps,
       no input-to-output path) and ``make gate-x UNIT=eu_ms_write
       LAYOUT_Z=64`` on that netlist (23,239 checks). On the new design
       ``make pnr UNIT=eu_ms_write LAYOUT_Z=64`` has no input-to-output
       path left and fails by 133.9 ps of setup at global route on the
       output ``msg_raddr`` (functional specification, section 13.8), so
       the engine layout is still open
   * - R50
     - The gate-level top runs used netlists from before the registered
       lane magnitudes and the replay-start fix, and a data run that made 19
       checks fewer than the RTL run on the same case file could not show
       which were missing.
     - Medium
     - The replay bench counts each kind of expectation of the case file
       (host beats, completion status, descriptors, APB read data, PSLVERR,
       polls, credits home), prints the counts given, replayed and compared
       and fails when an expectation was not compared.
     - ``make replay-rtl`` (17,765 checks, every expectation compared) and
       its planted fault on a copy (``make replay-rtl-dropped``, fails on
       the host beat it skips). On the netlists of the RTL of commit
       6a1ac86 ``make gate-top-x UNIT=eu_top_small`` passed (2,740 checks in
       390 cycles) and ``make gate-top-data UNIT=eu_top_small`` passed (17,765
       checks in 3,932 cycles), each with every expectation it replayed
       compared
   * - R51
     - ``dv/gate/tb_gate_top.sv`` stood beside the replay bench as a second
       top gate bench with the same port list, and the unit gate benches
       repeated their port declarations and X-check loop.
     - Low
     - The replay bench is the one top gate bench and takes the idle steps
       of the old bench (``+IDLE``). The unit gate benches share
       ``dv/gate/eu_gate_unit.svh``.
     - ``make gate-x`` of all 16 unit gate benches on synthesis netlists,
       each with as many checks as before or more (verification plan,
       section 3.6). The routed netlists of the earlier layouts are not on
       this machine, so they were not run again
   * - R52
     - A stale parity codeword is itself CRC-consistent, so no CRC guard can
       catch a rebuild from it, yet the README listed it as the block
       releasing wrong data as corrected.
     - Medium
     - The interface description (section 2.3) states a current stripe
       parity as the precondition of a rebuild request, with the outcome
       when it is not met.
     - ``rebuild_stale_parity`` on both builds, as the test of that outcome
   * - R53
     - A clean-clone CI run took 35 min 41 s at 94 % of the 8 cores, and the
       four top-level builds took about 6,400 s of its 16,161 s of CPU time.
     - Medium
     - The cost sat mostly in one object of each top build, where whole-array
       compares of host data in two rebuild tests became one C++ expression
       over 1,040 words. They compare beat by beat, every bench splits its
       model functions at 500 statements, the top build compiles its
       largest objects first, and make test starts its longest cases first.
       No test, mutant or proof was dropped, and the logs and coverage data
       of the compared tests are unchanged (verification plan, section 2).
     - The build CPU time of each top build from an empty cache fell from
       1,764 to 2,210 s to 617 to 882 s, and every compared log is unchanged
       (verification plan, section 2). The fresh-clone ``bash .ci/run`` of
       commit 826da47 passed in 29 min 35 s, under the 30 minutes with no
       margin, and the unoptimized unit benches of section 2 of the plan
       save an estimated 320 s of CPU more
   * - R54
     - A read with sensings was sent to its die while every soft slot held
       planes that waited for eu_ms. The channel sequencer sensed it and then
       waited for a soft slot credit before the transfer (interface
       description, section 2.4), so the die stopped and the clean reads
       queued behind it on that die waited for eu_ms to take a codeword. With
       six heavy reads on the small build (RETRY_COUNT 0, MS_LIMITS 12, 700 to
       900 bit errors a plane), the clean reads of the three stopped dies
       completed 4,039, 10,980 and 17,921 cycles after their requests, against
       238 for a clean read of an idle die sent with them, and 4,302, 4,593
       and 11,259 cycles against 729 with 13 heavy reads on the large build.
     - High
     - eu_seq keeps every read with sensings in a queue of held reads and
       links it onto its die's queue only when the soft slots spoken for
       leave room (functional specification, section 4). A first read with
       sensings leaves while they are fewer than the soft slots of the
       build. A Soft rung read, which is counted from its leave, leaves only
       when it still fits with them, and with one slot to spare while an
       uncounted read is out (R56). A held read is in no die queue, so the
       die's other descriptors still leave. A first read with sensings of a
       block over the threshold is counted only from its verdict, to keep
       the rate of section 3.3 (R56).
     - ``make test-top_small_soft_room`` and ``make
       test-top_large_soft_room``: every clean read of a heavy die within
       its allowance, at most 643 cycles against a bound of 1,346 on the
       small build and 1,162 against 2,539 on the large, and both fail on
       the earlier design. ``make test-seq_kinds`` holds a Soft rung read
       while eu_ms is stalled and lets a later hard read of its die leave
   * - R55
     - ``syn/constraint.sdc`` gave the unit ports input and output delays of
       1500 ps without ``-min`` or ``-max``, so 1500 ps was also the
       minimum and no port path was timed for hold. A one-flop unit at the
       fast corner had +1,492.1 ps of hold slack from an input straight to
       its flop and +1,545.5 ps to an output one inverter after it. The
       assembled top was timed for setup only with ideal clocks, although
       every unit has its own clock tree.
     - High
     - Every input has a minimum of 25 ps, the clock-to-Q of the fastest
       flop, and every output -25 ps, both measured from the unit's
       reference sink (its earliest register clock pin) once its clock tree
       is built, so the two budgets of a link sum to zero when the top
       clock tree brings the reference sinks of all units to one time. The
       hold repair of each layout pads an input by the spread of its own
       unit's tree only. The assembled-top run times hold at the fast corner and checks that every
       unit input changes no sooner than the 25 ps (functional
       specification, sections 13.1 and 13.6).
     - ``make pnr UNIT=eu_ms_unload``, ``UNIT=eu_rec_arb``,
       ``UNIT=eu_patrol``, ``UNIT=eu_xor``, ``UNIT=eu_precheck LAYOUT_Z=64``
       and ``UNIT=eu_llr LAYOUT_Z=128`` pass with every port delay from the
       reference sink (hold +5.0, +31.9, +28.3, +12.2, +11.0 and +23.3 ps at
       BC). ``make synth UNIT=eu_top_small`` and ``UNIT=eu_top_large`` meet
       hold at every unit input and top output on the RTL of commit 6a1ac86
       (+0.4 ps each, functional specification, section 13.6).
       With delays counted from the clock pin and a 50 ps latency floor,
       eu_ms_unload and eu_xor failed at the buffer limit of the hold repair
   * - R56
     - A first read with sensings of a block over the threshold, counted
       only from its verdict, could fail eu_bf and take the last free soft
       slot to wait for eu_ms while another such read had already been
       sensed at its die, which then waited for a soft credit until eu_llr
       freed a slot. With three heavy up-front reads on the small build and
       ten on the large (700 to 900 bit errors a plane, MS_LIMITS 12), a
       clean read of the die holding the sensed read completed 5,602 cycles
       after its request on the small build against a bound of 982, and
       4,494 against 1,537 on the large.
     - High
     - eu_seq counts the uncounted reads with sensings that have left the
       held queue. While one is out, one soft slot is kept out of reach of
       eu_ms. A Soft rung read leaves the held queue only when its own slot
       and that spare one still fit beside the soft slots spoken for, and a
       first read leaves while the soft slots spoken for are fewer than the
       soft slots of the build. A first read that fails eu_bf gives up its
       min-sum decode and goes on to the next rung when it would take the
       spare slot (functional specification, sections 3.2.1 and 4). A read
       with sensings keeps its place in the counts after its job ends until
       its hard plane is in or drained, because its die still senses it. The
       rate of section 3.3 is kept, because a clean first read is never held
       back by the rule.
     - ``make test-top_small_upfront_room`` and ``make
       test-top_large_upfront_room`` pass on seeds 1 to 3 (437 cycles
       against 1,125 and 1,636) and fail on the earlier design. ``make
       test-seq_kinds`` makes a first read give up while another waits
       sensed at its die, which fires ``a_soft_spare`` of ``eu_seq_chk`` on
       a copy of the RTL without the give-up. It also ends a first read
       with sensings and a Soft rung read by their deadlines while their
       dies sense them, then lets two first reads fail eu_bf, and checks
       that a soft slot stays out of reach of eu_ms. Those four checks fail
       on a copy of the RTL that drops an ended read from its count, where
       ``a_offered_kept`` of ``eu_seq_chk`` also fires. soft_rate keeps
       1.826 M codewords a second on both builds
   * - R57
     - A firmware record write ended (REC_STATUS.BUSY clear) when eu_rec_arb
       took it, although it could still wait there behind a full firmware
       slice of eu_rec. Within the reset sweep of the record cache, which
       takes nothing from its slices, the third and fourth of four writes
       ended while still in the arbiter, and a host lookup of the last
       block written then entered eu_rec ahead of them and read the old
       record. On the small build that read was issued without its
       sensings from the normal pool, although the written error count was
       over the break-even threshold.
     - Medium
     - The record interface carries a taken pulse in the cycle after the
       server has a request. eu_rec_arb reports it to each client once
       eu_rec's slice has the request, and eu_regs ends a write or reset on
       that pulse (register map, section 4.8, and functional specification,
       sections 9 and 10.1.1). Patrol record writes still leave their cursor
       when the arbiter takes them, as section 10.1.1 states.
     - ``make test-rec_fw_unit`` and ``make test-rec_fw_unit_small`` (14
       failed checks on the earlier design), ``make
       test-top_small_upfront_sweep`` (4 failed checks on the earlier
       design) and ``make test-top_large_upfront_sweep``

A further point from the recomputation of the budgets is kept as a
requirement rather than a fault. Reads of blocks over the threshold carry
three planes, so their rate is bounded by the read input at about 1.8 million
codewords a second, and the throughput target is measured on blocks below the
threshold.
