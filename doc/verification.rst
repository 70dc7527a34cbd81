===============================
Eupheme-LDPC Verification Plan
===============================

1 Environment
-------------

The block is verified in Verilator with a class-based SystemVerilog testbench
and one transaction-level reference model (package ``eu_model_pkg``). The model
and the tests are written from the functional specification and the interface
description, and expected values come from the model, never from the design.
The model is bit-accurate for both CRCs, the encoder, the syndrome, the
precheck verdict, the bit-flipping decoder and the layered min-sum decoder
(``eu_ref_ms``), which an integer NumPy port checks in turn (section 3.3).

The top-level testbench (``eu_tb``) drives every port group of ``eu_top_large``
or ``eu_top_small``:

* an APB driver with PSLVERR checks
* a request driver
* a channel-sequencer model with per-die queues, die credits, slot credits by
  pool, bursty and every-other-cycle TVALID, and injection of read-error flags
  and wrong-length planes
* die models that store the pages written through the encoder and return reads
  drawn from Gaussian threshold-voltage distributions with a retention shift,
  so retry offsets and sensings change the error counts
* stripes written across the dies of a stripe group, whose parity member holds
  the encoding of the XOR of the data members' user data and metadata
* a DRAM AXI4 slave with latency, reordering between IDs and error injection
* a host model with TREADY patterns that reassembles completions by TID
* a scoreboard that predicts each job's outcome and status from the planes
  that the sequencer model delivered, including the member jobs of a rebuild
* a patrol model that checks every patrol descriptor against the list, the
  cursor count and the die state at its offer, and predicts the record that
  each listed block is given

The sequencer model senses one descriptor of a die at a time. For every host,
retry or member read it counts the patrol sensings of its die that were still
running when the block offered the read, which is the wait of that read behind
patrol.

The bound checker modules of the RTL are compiled into every run, and a cycle
watchdog ends a hung test as a failure. Every test ends with a line of the form
``N passed, M failed`` and exits non-zero on any failure.

2 Running
---------

The targets of the following table run in CI through ``.ci/run``.

================= ================================================================
Target            What it runs
================= ================================================================
``make lint``     Verilator ``-Wall`` and slang on both builds
``make test``     The code-table checks, every unit test and every top-level test
``make coverage`` The merged coverage of the ``make test`` runs against its
                  limits (section 2.1)
``make mutants``  The 31 mutants of section 3.5, each against its test
``make elab``     Yosys ``read_slang`` on both builds, with no latch and no
                  problem reported by ``check -assert``
``make formal``   The SymbiYosys proofs and cover runs of section 3.4
================= ================================================================

``.ci/run`` starts ``make lint``, ``make elab`` with ``make formal``, and
``make mutants`` beside ``make test``, the last two at a lower priority. The
mutants take each test's baseline from its ``make test`` result. ``make
coverage`` runs once ``make test`` has finished, and the run fails when any of
the six targets fails. The mutant runner gives each free job slot to the
waiting mutant whose test took longest in ``make test``. It runs half of
``nproc`` mutants at a time beside ``make test`` and ``nproc`` once ``make
test`` has finished.

``make test`` hands every test to one parallel make run with ``nproc`` jobs.
The four top-level binaries (``top_large``, ``top_small``, ``macro_large`` and
``macro_small`` under ``build/``) start first. Up to ``TOP_AT_ONCE`` of them
verilate side by side, at most four and at most half of ``nproc``, and no more
than the memory holds at 1,500 MB a verilation once 8,000 MB are kept for the
work beside them (``dv/top.mk``). Each build splits its C++ into 24 parts,
which compile longest first through the jobserver of ``make test``, so the top
builds and the unit tests share its ``-j``. The unit tests run while they
compile, at nice 5, so that the top builds keep most of the machine. Make
starts a ready test only once every ready test ahead of it in its order has
started. The order therefore begins with the top-level runs of the longest
cases, by the CPU time of the longer of the two builds and with the
macro-model runs among them, then the longest unit tests and the unit tests of
the mutant table.

Codewords and host data in the testbench, the tests and the reference model
are copied and compared in a loop over the beats (``copy_codeword``,
``same_codeword`` and ``same_host`` of the model package). Verilator expands
a whole-array assignment of a codeword into 73 beat statements and most of
those into 16 word statements, and a whole-array compare into one expression
over every word, on which g++ spent about 14 minutes of CPU in one function of
``rebuild_stale_parity``. Loops over the 64 dies in the channel model carry
``/* verilator unroll_disable */``, which Verilator takes on a ``for`` loop
but not on a ``foreach``.

Every Verilator bench splits its model functions at 500 statements
(``--output-split-cfuncs`` in ``VFLAGS``), because the sequential logic
otherwise comes out as functions of up to 35,000 lines, which g++ compiles
slowly and which run slower. The following table gives the CPU time of the
builds from an empty cache, before and after the compares of host data were
written as loops and the functions were split. The top builds were measured
with ``make build/top_small/Veu_tb`` and the like, and the unit tests with
``make result-<test>``, which includes the run. Every test compared gave the
same log and the same coverage of ``rtl/``: 21 top-level tests, the seven
macro-model runs and 29 unit tests. Run side by side, ``random_s1``, ``soft``
and ``throughput`` took 181 s of CPU before and 144 s after on the large
build, and 123 s and 83 s on the small build.

==================== ============ ============
Build                Before       After
==================== ============ ============
``top_small``        1,764 s      617 s
``top_large``        2,210 s      838 s
``macro_small``      1,915 s      626 s
``macro_large``      2,189 s      882 s
``ms_unit``          404 s        297 s
``patrol_unit``      412 s        82 s
Every unit test      4,626 s      3,545 s
==================== ============ ============

The wall time of every test, with the build of a unit bench, is written to
``build/results/<test>.time``, and that of a top build to ``build.time`` in
its folder. The ``make test`` summary lists the 15 slowest above its last
line. ``.ci/run`` prints the wall time of each of its parts, and the mutant
runner the build and run time of every mutant and baseline it runs.

Every bench compiles through ccache (Debian package ``ccache``, installed by
``.ci/run``), with the cache in ``build/ccache``. A mutant copy uses the same
cache, so it recompiles only the objects that its fault changes. Without
coverage, the bench of ``seq_kinds`` took 57.6 s to compile from an empty
cache and 15.6 s for the copy of mutant m11, because only the object holding
the flattened model of ``eu_seq`` missed. With coverage, the bench of
``lib_syn`` took 153 s in ``make test`` and 58 s for the copy of mutant m30.
Both pairs were measured on the shared machine with every core busy. From an
empty cache, ccache adds about 3 % to a build (``make result-ms_unit`` took
315 s of CPU through ccache and 305 s without, run side by side), so it stays
on in a fresh clone for the mutant copies.

The last fresh-clone run of ``.ci/run``, of commit 826da47, took 1,775 s
(29 min 35 s) on eight cores, which
give 14,200 s of CPU in that time. The following table gives the CPU time of
its parts. They add up to about 12,400 s. No chain of one top build and its
runs is expected to come near the length of the run, because each top build
compiles in 24 parts and no top-level run takes more than 181 s of CPU. By
this estimate the run is bound by the CPU time of the whole, and a cut
shortens it by about an eighth of the CPU time it saves, so a run of 25
minutes needs a cut of about 2,200 s.

======================== ============ ==============================================
Part                     CPU time     Measured by
======================== ============ ==============================================
Top builds, four         2,963 s      ``make build/top_small/Veu_tb`` and the like
Top-level runs, 118      3,400 s      Estimate from the run times in ``dv/top.mk``
Unit tests, 31           3,545 s      ``make result-<test>``
Mutant copies, 30        2,200 s      Eleven copies with ``make test-<test>`` in the
                                      copy, the others estimated from their benches
Proofs and covers, 34    192 s        ``make formal-<run>``
``make lint``            95 s         ``make lint``
``make code-check``      16 s         ``make code-check``
======================== ============ ==============================================

Most unit tests run for about a second and spend nearly all of their CPU
time in g++ at the default ``-Os`` of Verilator. The benches of ``UNIT_O0``
in the Makefile are therefore compiled without optimization (``-CFLAGS
-O0``), and so are their mutant copies. The following table gives the CPU
time of each of these benches from an empty cache (``make test-<test>``) and
of its mutant copies together, each through the cache of its bench (``make
test-<test>`` in the copy), measured under ``/usr/bin/time`` on the shared
machine with the build and the run together. A copy is counted only where it
was measured in both builds, and a figure in brackets gives how many of the
mutants of the bench that is.

===================== ========== ========== ========== ==========
Test                  Bench -Os  Bench -O0  Copies -Os Copies -O0
===================== ========== ========== ========== ==========
``regs_large``        182 s      92 s       173 s      78 s (2 of 3)
``lib_syn``           117 s      87 s       88 s       66 s
``enc_smoke``         106 s      82 s       48 s       48 s
``seq_kinds``         87 s       83 s       50 s       39 s (3 of 4)
``patrol_unit``       70 s       49 s       25 s       16 s
``lib_ram_asap7``     22 s       12 s       19 s       13 s
===================== ========== ========== ========== ==========

The six benches take 583 s at ``-Os`` and 404 s at ``-O0``, and the copies
measured in both builds take 403 s and 259 s, so the cut saves about 320 s
of CPU. Every bench gave the same log and a coverage file equal byte for
byte at ``-O0``, and every mutant of these benches (m07, m11 to m14, m18 to
m20, m27, m29 and m30) gave the result of the mutant table, with the same
failing check as at ``-Os`` where both were run. By the estimate above the
cut brings the run from 1,775 s to about 1,740 s on an idle eight-core
machine.

The benches of ``bf_array``, ``ms_unit`` and ``model_selftest`` run for tens
of seconds and keep ``-Os``. So do ``ingress_smoke``, ``out_smoke`` and
``llr_smoke``, whose benches took 208 s, 208 s and 88 s at ``-Os`` and 116 s,
114 s and 78 s at ``-O0`` with the same results, because some of their
mutants run to the cycle watchdog of the bench. Without optimization the
copy of m21 took 94 s instead of 57 s, and the runs of m02 and m06 had used
more than 320 s each when they were stopped, against 81 s for the whole copy
of m06 at ``-Os``. The other unit benches were not measured at ``-O0``.

Keeping every module of the mutant table out of inlining (a ``no_inline``
Verilator configuration file) and compiling each C++ file on its own
(``--output-groups 0``) was also measured, so that a mutant copy would miss
the cache only on the files of its module, and it does not pay. The split
adds a third to a half to a bench built from an empty cache, and a fault that
changes the members of a class (m09) changes the precompiled header, so its
copy rebuilds every object. With the same commands as above, ``bf_array``
and its three copies took 1,048 s grouped and 1,051 s split, and ``ms_unit``
with the copies of m22 and m24 took 629 s and 660 s, both with the same
results.

``make model`` runs the two Murphi models of the record cache outside CI. It
needs the Debian package ``rumur``. ``make accuracy`` runs the min-sum
accuracy comparison of section 3.3, also outside CI.
``make pnr UNIT=<unit>`` lays out one unit and ``make gate UNIT=<unit>``
simulates its routed netlist (section 3.6), both outside CI.
``make test-macro-all`` runs every top-level case on the macro-model builds
from random initial state (section 3.2.3), and ``make test-seeds`` runs the
top-level tests on further seeds (section 2.2), both outside CI as well.

``make lint-unit UNIT=<unit> LAYOUT_Z=<n>`` runs Verilator ``-Wall``, slang
and the Yosys elaboration of ``make elab`` on one unit top at circulant size n
with the layout code table of that size (functional specification, section
2.6), outside CI. Without ``LAYOUT_Z`` it checks the unit at Z = 256. A unit
top takes interface ports that nothing drives or loads in the design, so the
Verilator run waives the undriven, unused and hidden-signal warnings of the
interface files and the one unused loop of eu_ms_read that an eu_ms top then
reports. It also waives the reserved-word warning on the ``abort`` port of an
eu_ms_read top, which Verilator takes for a C library name. The same
variable builds a unit bench, ``make synth`` and ``make pnr`` at that size. A
bench at a layout size should be given its own build folder (for example
``BUILD=build/z32``), and ``make accuracy`` refuses a layout size.

2.1 Coverage
~~~~~~~~~~~~

Every Verilator bench of ``make test`` is built with ``--coverage-line`` and
``--coverage-user``, and every run writes its own data file to
``build/coverage`` (``<test>.dat``, or ``<test>.<run>.dat`` for a test of
several runs). ``make coverage`` merges them with ``verilator_coverage`` and
runs ``dv/coverage/summary.py`` on the result, so no test runs twice. The
figures are taken over ``rtl/`` and both builds. A line counts as covered
when any line point over it was reached in any parameterisation of its
module, and a branch when its ``if``, ``else`` or ternary arm was reached.

The summary fails when fewer than 90 % of the lines or 90 % of the branches
are covered, when a test that passed wrote no data file, when a data file
has a line it cannot parse, when ``verilator_coverage`` is missing or fails,
and when a cover point of section 4 has no cover property or was never
reached, unless that point is a listed gap of ``dv/coverage/known_gaps.txt``
(section 5). A listed gap is printed with its reason, and one that was
reached is reported as ready to leave the list. A listed known issue that
failed without writing data is reported but does not fail the summary. It prints the files with the most uncovered
lines and branches.

The code left out of the figures is listed with its reason in
``dv/coverage/exclude.txt``, as the following table shows. Nothing else is
excluded.

============================ ================================================================
Excluded                     Reason
============================ ================================================================
``rtl/**/*_chk.sv``          Bound checker modules, which are verification code
``rtl/pkg/eu_code_pkg.sv``   Generated code table, checked by ``code-check``
``rtl/lib/eu_edge_pkg.sv``   Generated beat edge tables, checked by ``code-check``
``rtl/lib/asap7/*.sv``       Simulation models of the ASAP7 macros
``regs_header``              Test without simulation (header against the register document)
``accuracy_check``           Test without RTL (reference model against the NumPy port)
============================ ================================================================

2.2 Seed Sweep
~~~~~~~~~~~~~~

``make test`` runs every top-level test on seed 1, and also runs ``random``
on seed 2 on both builds and ``rebuild_odd`` and ``patrol_preempt`` on seed 2
on the small build. ``make test-seeds``
runs the top-level tests again on each seed of ``SWEEP_SEEDS`` (2, 3, 4 and 5
unless it is set). Every test draws from its seed through ``$urandom``: the
host data and pages it writes, the page and codeword of its reads, its flip
and soft plans, the channel and DRAM latencies, the order of DRAM responses
between IDs, the flow patterns and the PPROT value of every APB transfer. The
sweep therefore leaves no test out. A case that repeats a test on another
seed (``random_s1``, ``random_s2``, ``rebuild_odd_s2`` and
``patrol_preempt_s2``) runs as its test.

Each test runs on the builds that ``make test`` runs it on, except for five.
``rebuild_member_sensings``, ``rebuild_member_ms``,
``rebuild_group_write``, ``patrol_stop`` and ``patrol_lost`` run on the small
build only in ``make test``, and no reason for this is recorded. They use
dies 2 to 21 and at most four patrol entries, which both builds hold, and all
five passed when the large binary was run with seed 1, so the sweep runs them
on both builds.

The sweep runs the binaries of ``make test`` (``build/top_large`` and
``build/top_small``), ``SWEEP_JOBS`` at a time (2 unless it is set), seed by
seed and the longest tests of a seed first. A run is named ``top_<build>_<test>_s<seed>`` and writes its log,
exit status, wall and CPU time and coverage data under ``build/seeds``. It
passes on exit status 0, as in ``make test``. The target fails when a run
fails or leaves no status, and ends with the CPU time of its runs and ``N
passed, M failed``. ``SWEEP_ONLY`` limits it to the tests that match its
patterns, and ``SWEEP_SKIP`` leaves out the tests that match its own. It takes
the lock file of ``make test`` in its build folder.

The sweep has been run in part on the present sources, with ``SWEEP_ONLY``
set to ``random rebuild_% reset_every_rung patrol_% deadline_bound
backpressure die_isolation``. A first run, longest tests first, was stopped
after 37 runs. A second run, seed by seed, took the tests that the first had
not reached and was stopped during seed 3. The following table gives the
seeds on which each test finished. Of the 85 runs, 84 passed and
``top_large_rebuild_deadline_reuse_s4`` failed (section 5), with 5,415 s of
CPU time. The runs were made before the change to ``rebuild_deadline_reuse``
that section 5 gives, and on a form of ``backpressure`` that let any job end
by its deadline.

The other 37 top-level tests ran on seeds 2 to 5 on the RTL of commit
6a1ac86 with ``SWEEP_ONLY`` set to their names, 35 on both builds and
``note_lost`` and ``gate_ladder`` on the small build, in 4,884 s of CPU time.
Of the 288 runs, 285 passed. Both runs of ``parity_errors`` on seed 2 and
``top_large_sensing_error_s5`` failed, each on a random flip plan of 30
errors that the test expected ``eu_bf`` to correct. The model did not
correct either plan (the decode stopped on its stall rule or at its limit of
40 iterations with three to seven bits wrong), the job went on down the
ladder as section 3.2 of the functional specification states, and the design
agreed with the model. The specification promises no correction radius, so
the tests were at fault. Every plan whose correction a test's own check
needs is now drawn by ``corrected_plan`` of the test base class, which draws
again until the model corrects the pattern under the limits in force. A
first draw that the model corrects is kept, so the runs of ``make test``
keep their stimulus (the seed-1 logs of the ten changed tests are the same
as before on both builds). The ten changed tests (``parity_errors``,
``soft``, ``upfront_soft``, ``sensing_error``, ``soft_timing``, ``reset``,
``retry``, ``rebuild_stale_parity``, ``rebuild_odd`` and ``note_lost``)
then ran on seeds 1 to 5, and 93 of the 95 runs passed. ``rebuild_odd``
fails on seed 5 on both builds, with and without the change (section 5).

======================= ============ ============ =================================
Test                    Large build  Small build  Result
======================= ============ ============ =================================
backpressure            2 to 5       2 to 5       Pass
rebuild_deadline_reuse  2 to 5       2 to 5       Fail on the large build, seed 4
deadline_bound          2 to 5       2 to 5       Pass
rebuild_even            2 to 5       2 to 5       Pass
patrol_preempt          2, 3         2 to 4       Pass
reset_every_rung        2, 3         2, 3         Pass
rebuild_second_fail     2, 3         2, 3         Pass
rebuild_reset           2, 3         2, 3         Pass
rebuild_odd             2, 3         2, 3         Pass
die_isolation           2, 3         2, 3         Pass
random                  2, 3         2, 3         Pass
rebuild_guard           2            2            Pass
patrol_count            2            2            Pass
rebuild_erased1         2            2            Pass
rebuild_erased2         2            2            Pass
patrol_skip             2            2            Pass
patrol_threshold        2            2            Pass
rebuild_stale_parity    2            2            Pass
rebuild_member_sensings 2            2            Pass
rebuild_member_ms       2            2            Pass
rebuild_group_write     2            2            Pass
patrol_stop             2            2            Pass
patrol_lost             2            2            Pass
======================= ============ ============ =================================

3 Tests
-------

3.1 Unit tests
~~~~~~~~~~~~~~

The unit tests are listed in the following table. The two decoders have
testbenches written against the reference model. The other unit benches check
against independent computations written in the bench, and all but the record
cache bench are smoke benches.

=================== =================================================================
Test                Checks
=================== =================================================================
code-check          Structure, girth, encoder solvability and regeneration of the
                    code table
lib_fifo            FIFO and skid buffer against a queue, with backpressure, in the
                    flop form, the registered-head form with its next head, and
                    the RAM-backed form used over 4,096 bits
lib_fifo_asap7      The same with the ASAP7 macro tiling and the macro models
lib_arb             Round-robin arbiter against a pointer model
lib_crc             CRC steps against a bit-serial loop, and the check values
lib_rotator         Rotator against modulo indexing
lib_popcount        Popcount and OR tree against ``$countones``
lib_ram             RAM wrappers against an associative array
lib_ram_asap7       The same with the ASAP7 macro tiling and the macro models
lib_syn             Syndrome contribution and accumulator against H times the word
model_selftest      Reference CRC, encoder, verdict, bit-flipping decoder against a
                    bit-by-bit decoder, and the die model's offset response
bf_array_single     One eu_bf against the model, bit for bit, with backpressure, its
                    throughput, a bimodal mix of one- and nine-iteration successes,
                    the cycles of every decode (functional specification, 6.7), and
                    every returned beat at its instance a cycle after the array port
bf_array            Four eu_bf instances against the model, bit for bit, with and
                    without the dispatch keep bit, the cycles of every decode, and
                    every returned beat at its instance a cycle after the array port.
                    Both eu_bf benches end with configuration changes during
                    decodes (below)
ms_unit             One eu_ms against the model, bit for bit, over noise sweeps, offsets
                    0 to 3, iteration limits 0, 1, 7, 20 and 63, errors in columns
                    shared two layers back and in columns of three layers in a row,
                    back-to-back codewords, host backpressure, reset during a decode
                    and during a load, and jobs ended before their load, during it
                    and during the decode. The cycles, read stalls and forwarded
                    reads of every 1, 5 and 20-iteration decode are compared with
                    the schedule generator (functional specification, 7.4).
                    ``make test-ms_unit_long`` runs the same bench with four times
                    the codewords in most cases, outside ``make test``
llr_smoke           eu_llr and eu_bulk_share against a slot store model: every LLR
                    lane against its table and the soft code of its three plane
                    bits, table writes during a stream, one slot release a codeword,
                    a stream of 73 beats within three cycles a beat at full rate,
                    then random grant gaps, backpressure and plane loads of another
                    client on the shared port. Every LLR beat is on its link from
                    the cycle of the functional specification, 7.1, until taken
ingress_smoke       Slot store, credits, failed and drained planes, precheck verdicts,
                    and soft planes read back last beat first while bulk reads of
                    another soft slot hold their last beat in its bank queue
seq_kinds           ``eu_seq`` (64 jobs, 32 dies, 1 accumulator) against bench models of
                    the read channel, the decoders, ``eu_out``, the record cache,
                    ``eu_xor`` and ``eu_patrol``: host ladder outcomes, a rebuild from
                    clean and decoded members, an aborted rebuild whose held member is
                    ended by the sweep, a guard failure of the rebuilt codeword, patrol
                    results, a patrol read waiting while a host read holds its die, a
                    patrol request beside a host request held at the host limit, the
                    Soft rung offset at the lowest verdict weight of the earlier reads
                    (the first on a tie), Soft rung reads held while the soft slots
                    are spoken for, a first read with sensings that gives up its
                    min-sum decode while another waits sensed at its die, a first
                    read with sensings and a Soft rung read whose jobs end while
                    their dies sense them, and host and patrol deadlines, with
                    every slot released exactly once
xor_unit            eu_xor with 2 accumulators against models of the sequencer, of the
                    member sections of eu_out and of the slot store: stripes of 2 to
                    32 members, failed members, ended parents, groups without another
                    member, bursts of queued rebuilds, member sections of a parent
                    that owns no accumulator (and, with 1 accumulator, of an
                    accumulator the build lacks) sent into running rebuilds, and
                    reset mid-rebuild, with the rebuilt beats against the bench XOR of
                    the members and the K rule. Every store beat must reach one
                    client of eu_bulk_share a cycle later, and every fall of
                    member_beat.ready must follow a slot beat returned at the eu_xor
                    port while a member beat was taken
xor_unit_small      The same with 1 accumulator and 64 jobs
enc_smoke           Encoder against a serial encoder, wrong lengths, full rate
out_smoke           Completion gate, clean path, guard, status beats, and decoded and
                    status completions against clean traffic at a 90 % host (4
                    sections). Member results on the member port, also while it
                    stalls, end pulses of member and patrol jobs, rebuilt codewords
                    with the rebuild path, and decoder results back to back (guard
                    and decoder failures between successes, header gaps of 0 to 5
                    cycles, a held-off notice port, random iterations and corrected
                    bits on data beats) with their own counts
out_smoke_small     The same with 2 sections
regs_large          Register reset values, access types, counters, interrupts and
                    the record error address. The record port reports a write or
                    reset taken up to six cycles after its handshake, and every
                    command must have been taken when REC_STATUS.BUSY reads clear
regs_small          The same for the small build
regs_header         The C header against the register document
accuracy_check      ``eu_ref_ms`` against an integer NumPy port of the min-sum decoder
                    on 12 codewords, and the floating decoder of section 3.3
patrol_unit         ``eu_patrol`` and ``eu_rec_arb`` (8 cursors, 64 dies) against
                    cursor models in the bench, with a sequencer model of random
                    delays, results and idle dies, and a record port that answers
                    firmware reads out of order. Checks request order, one read a
                    die, page counts, record writes, stop, restart, zero pages,
                    dies outside the build and the count held at 4,095
patrol_unit_small   The same with 2 cursors and 32 dies
rec_arb_unit        ``eu_rec_arb`` with two random clients and out-of-order answers,
                    checking that the server takes the oldest request handed over
                    (the first client first in a shared cycle), its fields, routing
                    and one answer a request
rec_unit            ``eu_rec`` (2,048 entries, 16 MSHRs) against a record model in the
                    bench and an AXI memory with random latency, backpressure,
                    reordering between IDs and fetch and write-back errors. Checks the
                    record and error flag of every answer, one answer a request, the
                    write-back data, WSTRB and address, the memory after each flush,
                    the hit, miss, write-back and error events, resets under traffic,
                    and the hits and misses of blocks filled one at a time after a reset.
                    Three sweeps move a second operation on the same set over 24 cycles
                    behind a miss, a read and a set offset, and fail when no step held.
                    A last case hands a hit to the sequencer port behind a flush that
                    waits for a running walk and a write on the next set, both on the
                    firmware port, and measures the wait of the hit at its slice head
                    against the walk. Two more hand four firmware writes on one set over
                    from the first cycle after reset and look their blocks up during
                    and 0 or 50 cycles after the sweep. ``req_taken`` must follow every
                    port handshake by one cycle
rec_unit_small      The same with 512 entries
rec_fw_unit         ``eu_regs_rec``, ``eu_rec_arb`` and ``eu_rec`` (2,048 entries) with
                    four firmware writes through the registers, each polled until
                    REC_STATUS.BUSY reads clear, from the first cycle after reset and
                    after the sweep. A sequencer lookup of the last block 0 or 50
                    cycles later, lookups of the others and a firmware read must
                    return the written records, and each write must have reached the
                    firmware port of ``eu_rec`` when BUSY reads clear
rec_fw_unit_small   The same with 512 entries
=================== =================================================================

The benches of ``out_smoke``, ``llr_smoke``, ``xor_unit`` and ``bf_array``
take their slot store read port from one model (``dv/unit/lib/eu_unit_store.svh``).
It answers a read SLOT_RD_LAT + 1 cycles after taking it, or up to two cycles
later at a grant rate below 100 %, holds at most SLOT_RD_LAT + 2 reads open,
and keeps its last beat on rdata between answers.

One-cycle delays were planted in the read return paths of ``eu_xor``,
``eu_bf_array`` and ``eu_llr`` in a copy of the tree, with the results of the
following table. Every row is a deliberate test bug, applied to a copy of the
tree only.

.. list-table::
   :header-rows: 1
   :widths: 44 16 40

   * - Fault
     - Test
     - Result
   * - ``eu_xor_data``: the returned beat, its tag and its valid pass one more
       register ahead of the hold logic
     - ``xor_unit``
     - Fails on ``Assertion failed in
       tb_xor.u_xor.u_eu_xor_chk.a_clean_held_once``
   * - ``eu_xor_data``: a held beat is always taken from the port, a cycle
       after its rvalid
     - ``xor_unit``
     - Fails on ``FAIL cycle 412: job 18 rebuilt beat 0 differs from the
       member XOR``
   * - ``eu_xor_data``: a held beat is taken from the port, a cycle after its
       rvalid, unless a new beat returns in that cycle
     - ``xor_unit``
     - Fails on ``FAIL cycle 476: job 18 rebuilt beat 64 differs from the
       member XOR``
   * - ``eu_bf_array``: the return register is doubled (valid, instance index
       and data)
     - ``bf_array``
     - Fails on ``Assertion failed in
       tb_bf_array.u_dut.u_eu_bf_array_chk.a_rvalid_onehot``
   * - ``eu_bf_array``: the decoders take the port data a cycle after its
       rvalid instead of the return register
     - ``bf_array``
     - Fails on ``FAIL cycle 595: job 0 (valid, 0 errors) header ok 0
       iterations 6 corrected 497, model ok 1 iterations 0 corrected 0``
   * - ``eu_bf``: the load valid and data pass one more register at the
       decoder input
     - ``bf_array_single``, ``bf_array``
     - Fails on ``FAIL cycle 149: instance 0 job 0 header at cycle 149,
       expected 148 (0 steps)`` (359 failures in ``bf_array_single``, 180 in
       ``bf_array``)
   * - ``eu_xor``: the returned read valid and data pass one more register
       at the input of the unit
     - ``xor_unit``, ``xor_unit_small``
     - Fails on ``FAIL cycle 620: member_beat.ready falls only after a slot
       beat returned beside a member beat`` (1,616 failures in
       ``xor_unit``, 785 in ``xor_unit_small``)
   * - ``eu_bf_array``: the returned read valid and data pass one more
       register at the input of the unit
     - ``bf_array_single``, ``bf_array``
     - Fails on ``FAIL cycle 24: beat returned at the array port reached no
       instance a cycle later`` (34,463 failures in ``bf_array_single``,
       20,434 in ``bf_array``)
   * - ``eu_llr``: the returned read valid and data pass one more register
       at the input of ``eu_llr_read``
     - ``llr_smoke``
     - Fails on ``FAIL cycle 16: LLR beat 0 on the link from its due cycle
       16 until taken`` (4,297 failures). The bench before the cycle check
       passed with the delay (33,918 checks)

A delay at the return register of ``eu_xor`` or ``eu_bf_array`` is caught by
its bound checker, and a beat taken late by the bench data checks. A delay at
the input of any of the three units changes no value that these checks see,
so each bench also checks the cycle of the return at the ports. The
eu_bf_array bench requires every beat returned at the array port to reach
exactly one eu_bf instance in the next cycle with the same data (functional
specification, section 4.1). The eu_xor bench requires every fall of
``member_beat.ready`` to follow a cycle in which a slot beat returned at the
eu_xor port while a member beat was taken (section 13.3), and every beat of
the store to reach one client of ``eu_bulk_share`` a cycle later. The eu_llr
bench tags every store read with the plane that eu_llr reads. It requires
each LLR beat on the link from the cycle that section 7.1 gives, counted from
the store return of its plane 2 and the registered cycle of
``eu_bulk_share``, until the beat is taken. A delay inside ``eu_bf`` moves no
port value, only the timing of the results. It is caught by the decode cycle
check of the eu_bf bench (``tb_bf_timing``, bound to the ports of every eu_bf
instance), which compares the cycle of every result header with the figures
of section 6.7 of the functional specification.

The last case of both eu_bf benches changes the decoder configuration while
decodes run, one field group a phase: the thresholds (all 7 before, the reset
values after), the weight bounds (13-bit maximum before, zero after, with the
level 0 thresholds at 7), the stall limit (0 before, 1 after) and the
iteration limit (40 before, 10 after). Each phase dispatches one decode, and
on the four-instance bench also one on every instance, under the old
settings, changes ``cfg`` 16 cycles after the latest cycle by which the
decodes have started, then dispatches as many decodes under the new
settings. A decode has started by the cycle from which its header is due t
steps later (section 6.7), and it cannot take its last step before its last
beat has arrived plus t cycles. The phase fails unless every old decode has
at least 256 steps and its result still to come at the change. Every result
is checked against the model under the settings in force at its decode start
(section 6.5), and the codewords are drawn so that the two settings give
different results. The case runs in about 3.5 s in ``bf_array`` and 0.6 s in
``bf_array_single``.

A model that drives the inverse of its last beat outside the rvalid cycle was
tried. ``xor_unit``, ``bf_array``, ``llr_smoke`` and ``out_smoke`` passed with
it, but ``bf_array_single`` changed its stimulus from its second case on. The
cause was not found, so the model keeps its last beat.

The record cache bench (``dv/unit/rec``) takes the following readings where
section 9 of the functional specification leaves a choice.

* The pipeline takes one operation a cycle, so the two ports never hand in
  operations in the same cycle, and a cycle with both handshakes fails.
* The sequencer port carries lookups, set best offset and write patrol result.
  The firmware port carries firmware reads and writes, resets and flushes, with
  at most one flush open in random traffic, as at the top level, and two in
  the walk case.
* Set best offset writes bits 3 to 0 of ``req_record`` and write patrol result
  bits 20 to 8. A reset and a firmware write replace all 32 bits, and the other
  operations write nothing.
* Every operation other than a flush raises exactly one ``hit`` or ``miss``
  event, and every AW raises one ``writeback`` event. A ``record_error`` event
  follows its error response within 8 cycles.
* A lookup that arrives up to 8 cycles after a failed fetch of its block may be
  answered as a waiter of the fetch, with ``rsp_err``, or as a hit, without it.
* ``stat.busy`` is high while an AXI transaction has been open for two cycles
  or more, and ``stat.mshrs_used`` counts at least those transactions.
  ``stat.busy`` is also high while an operation handed over in an earlier
  cycle is still in its slice and while a response is owed.
  ``stat.flush_busy`` is low from the fourth cycle without an open flush, and
  the whole of ``stat`` is zero when nothing is open.
* The record and error flag of a flush response are not checked.

A fetch error is injected only when the miss was the one operation on its
block since the last fill, and a write-back error only when the data written
equals the newest version of the record and no older one. The bench then knows
which operations the replaced or lost record carried. After a reset, four
blocks in each of two neighbouring sets, filled one after another, must never
miss, because tree pseudo-LRU places them in four different ways, and five
blocks of one set read in turn must miss at least once a round. The whole
memory is compared with the model after each flush requested with nothing else
open. A flush under traffic must see ``flush_busy`` and the B responses of the
write-backs open at its request, and a block whose cached record surely
differs from the DRAM at the request (answered by a lookup after its last
write, with no fill or write-back since) must be written back before the
answer.

In the walk case, both sets of the hit and the write hold four dirty ways
when the first flush is taken. The hit must leave its slice at most 4 cycles
after the second flush is taken (one cycle for the order count and two
grants of the round robin), and its wait must not exceed the walk time of the
first flush by more than 4 cycles. Every answer is checked against the model
as in the random phases, and the memory is compared after a closing flush.
The following table gives the readings of seed 1.

======== ========== ================ ============== =========================
Build    Sets       Hit alone        Hit in case    First walk
======== ========== ================ ============== =========================
Large    512        2 cycles         527 cycles     530 cycles
Small    128        2 cycles         143 cycles     146 cycles
======== ========== ================ ============== =========================

3.2 Top-level tests
~~~~~~~~~~~~~~~~~~~

Every top-level test runs on both builds as ``top_large_<name>`` and
``top_small_<name>``. The tests are listed in the following table.

=================== =================================================================
Test                Checks
=================== =================================================================
smoke               Pages written through the encoder and read back clean
encoder             Encoder output against the model
decode              Reads with errors within bit-flipping reach, data and status
zero_syndrome       Error pattern equal to a valid codeword is not marked good
all_zero            An all-zero read is not marked good
parity_errors       Errors confined to parity bits, 1 to 30 a read, each pattern one that
                    the model corrects
erased              Erased page completes as erased
protocol            Plane for a job that expects none, unexpected plane, read-error
                    flag, short and long planes
retry               A failing first read, a retry that succeeds, best offset updated
deadline            Expiry in each waiting place, then immediate reuse of the entry
deadline_blocked    Expiry of queued jobs while the channel holds ``desc_ready`` low
dram_error          Record fetch error response
record_race         Record update racing a miss to the same block
bypass_latency      First and last clean beat within 12 and 80 cycles, bursty input,
                    decoders busy, 32 jobs in recovery
table_full          Request backpressure when the host share is full
die_isolation       A die in recovery does not hold back another die
reset               Reset with jobs mid-ladder, then clean traffic
throughput          Codewords a second with every codeword in error
throughput_bimodal  Codewords a second with every codeword in error, half corrected
                    by the model in one iteration and half in nine, each nine-iteration
                    success unloaded with its 65 beats
backpressure        Host at 90 % acceptance under mostly clean load with decodable and
                    heavy jobs. Every clean and decodable job completes as the model
                    predicts before its deadline, and a heavy job completes
                    uncorrectable before its deadline or ends by it. Clean and
                    decoded completions and heavy jobs ending either way must be seen
random_s1           Random traffic with backpressure and errors, seed 1
random_s2           Random traffic with backpressure and errors, seed 2
soft                A die-model page that no hard read decodes and its sensings do,
                    the Soft rung at the offset of lowest verdict weight of the
                    earlier reads (the first on a tie), a page that min-sum cannot
                    correct, a Soft-rung hard plane corrected by bit-flipping, a
                    decode after MS_LIMITS changes, two jobs whose Soft-rung hard
                    plane is a read error after a failed eu_bf at Retry 1 or a
                    failed eu_ms of an up-front read, each uncorrectable with the
                    iterations of that earlier decode, and die-model pages whose
                    retries all fail, of which at least one is corrected by min-sum
upfront_soft        First reads with sensings on blocks at the break-even threshold,
                    released clean, by bit-flipping, by min-sum, by min-sum through
                    the LLR table the record selects, and clean at Retry 1, a first
                    read below the threshold hard at offset 0, the records read
                    back, and a later read starting at the new best offset
upfront_sweep       Four record writes at the break-even threshold or over from the
                    start of the test, within the reset sweep of the record cache,
                    then reads of the four blocks from the last written on, each of
                    which must start with sensings
sensing_error       Read errors, short and long planes in the sensing planes while
                    eu_bf decodes the hard plane for 40 iterations, a hard-plane
                    read error, a Soft-rung read ending uncorrectable after a failed
                    sensing, STAT_READ_FAIL after six failed planes, and a failed
                    sensing beside a bit-flipping success
soft_timing         eu_bf ending before the last sensing plane (input at a fifth of
                    full rate, stall limit 1) and after it (many iterations at full
                    rate), and sensings of 10 us on two dies while hard reads of
                    other dies complete
soft_rate           Host reads of over-threshold blocks, clean at their best offset
                    with 4 us sensings, 300 on the large build and 120 on the small,
                    every one with sensings, at no less than the 1.8 M codewords a
                    second of the read input
record_wb_wait      Lookup and firmware read of a block whose write-back has its B
                    response held, read issued only after the B
record_flush_merge  Set offset joining a held write-back, then a flush (case 1)
record_refetch_err  Lookup joining a held write-back, a flush, and an error on the read
                    after the B (case 2)
record_p1_hold      Firmware write swept over the cycles around a lookup miss, one
                    DRAM read each (case 3)
record_p2_hold      Lookup swept over the cycles around a held fill, one DRAM read
                    each (case 4)
record_port_order   Firmware read swept around a set offset, no old record after a
                    new one (case 5)
record_flush_walk   Flush of two dirty ways in each of two neighbouring sets, at sets
                    0, 20 and the last pair (case 6)
record_guard        Guard failures leave the record unchanged, and a clean retry after
                    one moves only the best offset
record_wb_error     Write-back error raises RECORD_ERROR and loses the update, and
                    REC_ERR_ADDR holds the block of a write-back and a fetch error
patrol_preempt      Host reads that arrive during a patrol sensing of an
                    over-threshold block are issued at once, wait behind that one
                    sensing and start with sensings, while patrol reads never have
                    sensings
patrol_count        One bad page of four codewords in error counts once, host reads
                    of it during and after the pass leave the count, and an erased
                    codeword and a failed read each mark their page
patrol_skip         Listed blocks with the detected flag set get no read and no
                    write, and a second pass over the written blocks reads nothing
patrol_threshold    A host read before the pass starts with one hard sensing, and
                    one after the pass that took its block to BREAK_EVEN starts with
                    sensings
deadline_bound      Random traffic over the ladder with patrol running, explicit
                    deadlines, a 20 us guard and 90 % host acceptance: every
                    completion before its deadline, and no host read behind more
                    than one patrol sensing
soft_room           Clean reads of every die whose read with sensings finds the soft
                    slots held for eu_ms, each done within an allowance of a clean
                    read of an idle die sent with them, and the heavy jobs
                    uncorrectable by min-sum at the Soft rung
upfront_room        A clean read of a die whose up-front read ends its sensings
                    while every soft slot holds planes that wait for eu_ms in a
                    design that sends each failed first read there, done within
                    an allowance of a clean read of an idle die sent with it,
                    and the up-front jobs clean at Retry 1
bf_config_start     Decoder register writes during an eu_bf decode, one group a
                    phase (thresholds, weight bounds, stall limit, iteration
                    limit). The decode under the old values fails at its limit and
                    its job ends clean at Retry 1, and the write falls between the
                    latest decode start that a calibration read allows and the
                    earliest cycle the new value would act. The job must end as
                    the old values give, Retry 1 no sooner than 2,920 cycles after
                    the hard plane, and the next job as the new values give
=================== =================================================================

The following tests run on the small build only.

=================== =================================================================
Test                Checks
=================== =================================================================
note_lost           A decoded result waits for a result section behind two decoded
                    completions that the stopped host holds, and reaches the gate
                    after the deadline completion of its job. The job gets its
                    deadline completion only, the result is dropped as one
                    duplicate claim (STAT_DUP_CLAIM, IRQ_STATUS.DUP_CLAIM and its
                    clear), and the freed entries serve new jobs
gate_ladder         The identity, build and reset values of the register map, a
                    setup read back over APB (retry count 0, MS_LIMITS, one LLR
                    table, byte strobes, PSLVERR), then one clean codeword through
                    the bypass, one corrected by bit-flipping and one that fails
                    its Hard read and is corrected by min-sum at the Soft rung,
                    with the counters of those three jobs. It is the test of the
                    gate-level run (section 3.6.1)
=================== =================================================================

A deadline completion must be one zero beat with 0 iterations, and its path
and retry count must be those of the rung that the job was on when the sweep
marked it ended (bit-flipping for the Hard and Retry rungs, min-sum for the
Soft rung and rebuild for the Rebuild rung). The scoreboard knows the rung of
the job's last read but not the cycle of the sweep. Once that read has
delivered its hard plane without completing the job, the job may already be
on its next rung, so the path and retry count of either rung are accepted.
The corrected-bit field of a deadline completion is not checked, because no
decode completes the job and neither the interface description nor the
functional specification gives a value for it.

A first read with sensings of a block at or over the break-even threshold,
whose hard plane fails eu_bf or its guard while both sensings arrive without
error, gives up its min-sum decode only when section 4 of the functional
specification allows it. Its job then gets the read of its next rung (Retry 1,
or the Soft rung when RETRY_COUNT is 0) with no min-sum decode of the first
read. The scoreboard takes the second read of such a job as a give-up when the
model's min-sum decode of the first read would have completed the job, or
when the second read is offered sooner after the last plane of the first than
the 73-cycle load and the write stream that section 7.4 of the functional
specification gives for the largest tabled iteration count at or below the
model's. After a give-up the first read has failed without a min-sum decode,
so an uncorrectable status whose last decode is that read carries its eu_bf
decode. Otherwise the ports cannot tell a give-up from a failed eu_ms decode,
and such a status may carry either. A second read after any other first read
is judged as before.

The decision falls between the last plane of the first read and the offer of
the second, and the scoreboard checks that some cycle of that window allows
it. At each cycle every other job is given each state that the ports leave
possible for it, as the following table shows, where V is 64 cycles (the
8-cycle verdict, turns of the job table and the 3 registered cycles of the
counts) and E is 16 cycles.

=============================== ================================= =========================================
State of another job            Possible from                     Possible until
=============================== ================================= =========================================
Uncounted first read with       Its request handshake (a member:  Its hard plane + V, its last plane + V
sensings                        the hard plane of its parent's    when the hard plane failed, and open while
                                Soft rung read)                   the read is not offered or not delivered
Counted first read that needs   Its hard plane                    The offer of the job's next read, or its
decoding                                                          completion (a member: its parent's
                                                                  completion + 20,000), and never before
                                                                  its last plane, + E
Counted Soft rung read          The earliest end of the job's     Its hard plane + V, or as the row above
                                previous step                     when it needs decoding
After a leave                   The start of either span above    The offer of that read + 4
Unseen member of a rebuild      The hard plane of the parent's    Open while the parent is live
over the threshold, uncounted   Soft rung read
Read offered after its job      The job's request handshake       Its last plane + V
ended, uncounted or counted
=============================== ================================= =========================================

With C_o the other jobs counted and U the reads uncounted, a cycle allows a
give-up when C_o + 1 + (1 if U > 0) > NUM_SOFT, or when C_o + 2 + (1 if
U > 0) > NUM_SOFT and a leave may have been taken within the 4 cycles before.
A job that may be either uncounted or counted is taken as whichever allows
the give-up. The earliest end of a step is the hard plane of its read, or its
last plane when it had sensings, and for an eu_bf failure after I iterations
17 + 73 (I - 1) cycles after the hard plane (section 6.7 of the functional
specification). A give-up that no cycle of its window allows fails. A second read
that cannot be told from a failed eu_ms decode, with no cycle of its window
allowing a give-up, is taken as that decode, so its status must carry it.

A give-up is shown by the counts at the ports when a cycle allows it on
certain states alone: an uncounted first read and a counted Soft rung read
from their offer + 4 to their hard plane, and a first read that fails eu_bf
counted from its hard plane + V to its last plane, each ending at the deadline
of its job less the guard and one tick. Every other give-up that passes is
undecided. A run prints with its figures the give-ups, those shown and those
undecided, the second reads that may follow either a give-up or an eu_ms
decode, and those taken as eu_ms decodes.

The check cannot catch a design that also gives up at C + (1 if U > 0) =
NUM_SOFT, which section 4 queues for eu_ms. Such a give-up differs from an
allowed one by a single count at the decision, and the ports show neither the
cycle of the decision inside its window, nor the cycle in which another job's
count ends (its own give-up or the read of its planes by eu_llr) inside that
job's window, nor the cycle in which a read leaves the held queue, which can
be any time up to its offer. In ``upfront_room`` on the small build, seed 1,
such a design gives up the first read of a third fill job with the busy die's
read uncounted and no other job counted, but the window of that give-up
overlaps the window in which the earlier give-up of another fill job may
still have held its count, so the give-up passes as undecided.

Every test ends with an idle check. Once the channel, host, DRAM and encoder
models are idle, JOBS must read zero by the later of 32 cycles after that
point and 750 cycles after the last completion. The 750 cycles are the stop
of an ended ``eu_ms`` decode after its first iteration and zero test (604
cycles, section 7.3 of the functional specification) and the 73-cycle loads
of the two codewords that ``eu_llr`` may hold. One sweep pass
(4 x NUM_JOBS cycles) is added when a rebuild parent ended by its deadline
with members, because its members are marked ended within that pass.

The nine-iteration codewords of ``throughput_bimodal`` are grown from the seed
at the reset BF_LIMITS (MAX_ITER 40, STALL_LIMIT 4), because random errors that
the model corrects rarely take more than six iterations. A start of 80 random
errors that the model corrects gains one error at a time, chosen among the bits
that share a check with an existing error. Up to 48 candidates are tried a
round, and the first that the model still corrects in more iterations (nine at
most) is kept, or else one that keeps the count. Eight patterns are grown on
the large build and four on the small. Each nine-iteration codeword is one of
them with every column rotated by the same random amount, which the
quasi-cyclic code and the column order of the decoder map onto the same
decode, and the model decodes every rotated pattern again before it is used.
The one-iteration codewords carry 32 random errors that the model corrects in
one iteration. The codewords come in pairs of one of each in random order, and
the warm-up ahead of the measurement is a whole number of pairs, so the
measured codewords average exactly five model iterations. The test checks the
iteration count that the scoreboard's model gives for every delivered plane.

In ``soft_room`` each of the heavy reads, six on the small build and 13 on
the large one, has a die of its own, and each of its planes carries 700 to
900 bit errors. RETRY_COUNT is 0 and MS_LIMITS 12, so every heavy job reads
once hard and once with sensings at the Soft rung, and the model fails both
decoders on it. A sensing of the die model takes 20 cycles, and the first beat
of a read follows its last sensing by 0 to 20 cycles. The clean reads of every
heavy die and of one idle die are requested together once three conditions
hold: every heavy hard plane is in, as many Soft-rung reads as there are soft
slots and eu_ms decoders together have all their planes in, and every eu_bf
decode of a heavy plane is over even if one instance took all of them in
turn (section 6.7 of the functional specification, at the largest iteration
count of the model). From then on the soft slots hold planes that wait for
eu_ms. Each clean read is timed from its request handshake to its last host
beat, and a clean read of a heavy die may take longer than the idle-die read
by the allowance of the following table, where H is the number of heavy dies.

============================ ==================== ==========================================
Term                         Cycles               Reason
============================ ==================== ==========================================
Sensings of the read ahead   3 x 40               A read with sensings ahead on the same die
Transfer of the read ahead   3 x 73               Its three planes back to back (interface
                                                  description, section 2.4)
Other clean reads            H x 73               One plane each on the one read stream
Soft transfers               NUM_MS x 3 x 73      A read with sensings let through by each
                                                  eu_ms that frees a soft slot
Host port                    65                   One other completion open beside it
Spread                       40 + 20 + 2 (H + 1)  Record fetch and sensing latency of the
                                                  models, one request and one descriptor a
                                                  cycle
============================ ==================== ==========================================

The allowance is 1,135 cycles on the small build and 1,879 on the large one.
The test passes on both builds, with the worst clean read of a heavy die at
643 cycles on the small build and 1,162 on the large one (``make
test-top_small_soft_room``, ``make test-top_large_soft_room``). On the design
before finding R54 of the design review it failed on both builds with the
figures of that finding.

In ``upfront_room`` the break-even threshold is 4 and every block of the test
has 40 pages with errors in its record, so every first read has sensings.
There is one fill job for every soft slot and every eu_ms (F = 3 on the small
build and 10 on the large one), each on a die of its own, and one more job on
the busy die, the next one. Every plane of a first read carries the same 700
to 900 bit errors, so the model fails both decoders on it, eu_ms after the 12
iterations of MS_LIMITS, and the Retry 1 read (RETRY_COUNT 1) is clean. The
records are written before any request, and the busy die's job is requested
ahead of the fill jobs, so every first read leaves eu_seq before any verdict.
The die model ends the sensings of the busy die's read only at the trigger
and otherwise times the dies as in ``soft_room``. The trigger is the cycle by
which every first read of the fill jobs is in and every eu_bf decode of them
is over, even if one instance took all of them in turn. A design that sends
every fill job to eu_ms then holds every soft slot with planes that wait for
eu_ms, and the busy die's read must wait for a soft slot at its die. At the
trigger a clean read of the busy die and one of an idle die are requested
together. Each is timed from its request handshake to its last host beat, and
the busy-die read may take longer than the idle-die read by the allowance of
the following table.

============================ ==================== ==========================================
Term                         Cycles               Reason
============================ ==================== ==========================================
Sensings of the read ahead   3 x 40               The up-front read ahead on the same die
Transfer of the read ahead   3 x 73               Its three planes back to back (interface
                                                  description, section 2.4)
Other reads                  (F + 1) x 73         One plane of the idle-die read and of the
                                                  Retry 1 read of each fill job on the one
                                                  read stream
Host port                    65                   One other completion open beside it
Spread                       40 + 20 + 4          Record fetch and sensing latency of the
                                                  models, one request and one descriptor a
                                                  cycle
============================ ==================== ==========================================

The allowance is 760 cycles on the small build and 1,271 on the large one,
less than the 2,887 cycles of the shortest eu_ms decode of five iterations or
more (the 73-cycle load and the 2,814-cycle write stream of section 7.4 of the
functional specification), so no eu_ms decode fits in it.

The test passes on both builds on seeds 1 to 3, as the following table shows
(``make test-top_small_upfront_room`` and ``make test-top_large_upfront_room``
for seed 1, the same binaries with ``+SEED=2`` and ``+SEED=3``). The bound is
the latency of the idle die's clean read plus the allowance. In every run the
first reads that found no spare soft slot gave up their min-sum decode, two
on the small build and one on the large one, and the scoreboard took each
give-up from its timing or its model outcome (section 3.2). On seed 1 both
give-ups of the small build are shown by the counts at the ports and the one
of the large build is undecided.

===== ============ ============ ============ ============
Seed  Small seen   Small bound  Large seen   Large bound
===== ============ ============ ============ ============
1     437          1,125        437          1,636
2     437          1,125        437          1,636
3     437          1,125        437          1,636
===== ============ ============ ============ ============

The case numbers are those of section 9.3 of the functional specification.
The top level cannot see the cycle in which a port hands an operation to the
record cache, so the tests of cases 3 to 5 sweep one operation over the
cycles around the other, one fresh block a step, and check the outcome of
every step.

3.2.1 Rebuild tests
'''''''''''''''''''

The rebuild tests run on both builds like the others and are listed in the
following table.

====================== ==============================================================
Test                   Checks
====================== ==============================================================
rebuild_odd            Stripes of five and three members rebuild a data member and the
                       parity member, with K in both CRC fields, data against the
                       page written, one member decoded by bit-flipping and one
                       clean at Retry 1
rebuild_even           Stripes of four and eight members rebuild without K, and a
                       group without the failed die or with no other member ends at
                       once
rebuild_second_fail    A member that fails its own ladder ends the rebuild as
                       uncorrectable with no data
rebuild_erased1        One erased member in stripes of five and four (R10)
rebuild_erased2        Two erased members in stripes of five and eight (R10)
rebuild_deadline_reuse A parent deadline with two members held at the channel, then
                       the next rebuild on its accumulator returns its own data (R11)
rebuild_reset          Reset mid-rebuild, every pool, credit, entry and accumulator at
                       its reset value, then a rebuild from scratch
reset_every_rung       Reset while a Hard decode runs in eu_bf, a Retry 1 read waits
                       at the channel, a soft read stops inside its first sensing
                       plane, an eu_ms decode is mid-iteration, a rebuild holds an
                       accumulator with two members in and two at their dies, a
                       patrol sensing is outstanding, a record write-back waits for
                       its B response, a record fetch waits for its R beat and a
                       completion is held by the host. Random traffic through every
                       rung follows, with two rebuilds, a patrol pass and a probe of
                       the 16 record misses, and every pool, credit, entry, MSHR and
                       accumulator is back at its reset value when it drains
rebuild_guard          Two members whose Hard reads fail the guard after a decoder
                       success count in STAT_MISCORRECTION and set MISCORRECTION,
                       while rebuilds with and without K and a group without the
                       failed die leave STAT_REBUILD_GUARD and REBUILD_GUARD as the
                       model predicts, with the irq pin and the clear of both bits.
                       STAT_REBUILD_GUARD (0x08B0) is the last mapped counter and
                       0x08B4 gets PSLVERR
rebuild_stale_parity   A data member written again after the parity of its stripe, in
                       stripes of five (member decoded by bit-flipping) and four
                       (member clean), is rebuilt as the model predicts. Both
                       parents complete as corrected by rebuild with the XOR of the
                       stored pages, which passes both CRCs and differs from the page
                       written, and STAT_REBUILT counts both while
                       STAT_REBUILD_GUARD and REBUILD_GUARD stay clear. This is the
                       outcome that the interface description (section 2.3) gives
                       for a rebuild request whose stripe parity is not current
====================== ==============================================================

The following rebuild tests run on the small build only.

======================= =============================================================
Test                    Checks
======================= =============================================================
rebuild_member_sensings A member on a block over the break-even threshold starts with
                        sensings from the soft pool at its best offset, the other
                        members read hard from the rebuild pool
rebuild_member_ms       A member whose Hard and Retry reads fail is released by
                        min-sum on its Soft rung, and the rebuild completes
rebuild_group_write     A stripe-group write while a rebuild of the group runs reaches
                        only the next rebuild, which reads the new members
rebuild_odd_s2          rebuild_odd with seed 2
======================= =============================================================

The parent's codeword fails its Soft rung through a retention shift of 2.0
state spacings on the parent's die and block only, so the other members read
clean or decode. Each test first checks on the die model alone that
bit-flipping fails at every Hard and Retry offset and that min-sum fails on
the sensings around offset 0, and after the run that the model's Soft rung of
each parent failed on the planes delivered. The retry count is 2 in these
tests to shorten the ladders.

The scoreboard matches a descriptor with no live host request to a live
parent in the Rebuild rung that shares its block, page and codeword index and
whose group holds its die. It predicts each member's ladder as a host ladder
from the rebuild pool, and the parent's data as the XOR of the members'
systematic beats with K in both CRC fields for an even number of members,
followed by the guard. It fails a member requested while four earlier members
are in flight (those not yet read count as in flight) and a member first
offered more than 2,000 cycles after an earlier member was erased. A parent
whose stripe a test has made stale must return data that differ from the page
written. A member of a parent that ended by its deadline may still issue reads
for up to 20,000 cycles, and such reads are counted rather than predicted.
An uncorrectable completion with the rebuild path must carry 0 iterations in
every case (section 2.6 of the interface description). Its corrected-bit
field must be 0 when the rebuilt codeword failed the guard (section 10.2 of
the functional specification). It is not checked when the rebuild aborted or
the stripe had no other member, because no codeword reached the guard and
neither document gives a value for that case.

3.2.2 Patrol tests
''''''''''''''''''

Every patrol test ends its pass by reading PATROL_STATUS, IRQ_STATUS and the
patrol counters, and reads the record of every listed block through REC_CMD
and from the DRAM after a flush.

The following patrol tests run on the small build only.

====================== ==============================================================
Test                   Checks
====================== ==============================================================
patrol_stop            PATROL_CTRL.STOP mid-pass ends the pass with PASSES, NEXT and
                       PATROL_DONE as for a normal pass, record writes and counters
                       for the finished blocks only, no later patrol read, and a new
                       pass that covers the rest
patrol_lost            A patrol read held at the channel past its deadline ends Lost,
                       its plane is drained as a late plane, and the cursor reads the
                       same codeword again
patrol_preempt_s2      patrol_preempt with seed 2
====================== ==============================================================

3.2.3 Figures and random initial state
''''''''''''''''''''''''''''''''''''''

The figures of the deadline bound and of the throughput tests, measured with
seed 1 in the fresh-clone CI run of commit ccbcca9, are given in the
following table.

============================================ ================================= ============== ======
Target                                       Figure                            Requirement    Result
============================================ ================================= ============== ======
``make test-top_large_deadline_bound``       Worst margin 18.44 us             0 us or more   PASS
``make test-top_large_deadline_bound``       Patrol wait worst 1 sensing       At most 1      PASS
``make test-top_small_deadline_bound``       Worst margin 18.92 us             0 us or more   PASS
``make test-top_small_deadline_bound``       Patrol wait worst 1 sensing       At most 1      PASS
``make test-top_small_throughput``           1.395 M codewords a second        1.0 M          PASS
``make test-top_large_throughput_bimodal``   4.249 M codewords a second        3.5 M          PASS
``make test-top_large_throughput_bimodal``   5.00 model iterations on average  At most 5      PASS
``make test-top_small_throughput_bimodal``   1.078 M codewords a second        1.0 M          PASS
``make test-top_small_throughput_bimodal``   5.00 model iterations on average  At most 5      PASS
============================================ ================================= ============== ======

Each build has a second top-level binary on the ASAP7 macro models of the RAM
wrappers (``+define+EU_ASAP7_MACROS`` with ``rtl/lib/asap7.f``), whose read
data is random in every cycle but the one after a read. The same binary is
built with Verilator ``--x-assign unique --x-initial unique`` and run with
``+verilator+rand+reset+2`` (``dv/xinit.mk``), so every variable and unreset
flop also starts from a seeded random value. A reader that takes RAM data
outside its read cycle, or a flop or checker that depends on its value before
the first reset edge, fails these runs. The runs are given in the following
table.

==================================== ==========================================================
Run                                  Tests, with the seed of the test and of the initial values
==================================== ==========================================================
``top_large_xinit_s1``               smoke and random, seed 1
``top_large_xinit_s2``               smoke and random, seed 2
``top_small_xinit_s1``               smoke and random, seed 1
``top_large_macro_rebuild_odd``      rebuild_odd, seed 1
``top_small_macro_rebuild_odd``      rebuild_odd, seed 1
``top_large_macro_soft``             soft, seed 1
``top_small_macro_soft``             soft, seed 1
``top_large_macro_bf_config_start``  bf_config_start, seed 1
``top_small_macro_bf_config_start``  bf_config_start, seed 1
==================================== ==========================================================

``make test-macro-all`` runs the whole top-level test list on the macro-model
builds, outside CI. It runs every case of ``TOP_CASES`` on both builds and
every case of ``TOP_SMALL_CASES`` on the small build, 113 runs in all, each
from random initial state with the plusargs above. The seed of a case is also
the seed of its initial values, which is 2 for ``random_s2``,
``rebuild_odd_s2`` and ``patrol_preempt_s2`` and 1 for every other case. A run
is named ``top_<build>_macro_<case>`` and writes its command line, log, status
and time to ``build/macro_all``. Two runs go side by side (``MACRO_ALL_JOBS``),
and the small build and the cases that ``make test`` does not run on the macro
builds go first. ``MACRO_ALL_BUILDS=small`` runs one build and keeps the
results of the other. A run passes when it exits with status 0 and its log
holds a line ``N passed, 0 failed`` with N above zero. The target ends with a
line of the same form and fails on any run that failed or did not run.

The two builds were run one after the other on the RTL and testbench of
commit 826da47, at nice 10 on the shared machine beside a layout run. Their
results are given in the following table. The 111 runs made 485,281 checks in
3,868 s of CPU time, and no run failed.

================================================== ===== ====== ====== ===========
Target                                             Runs  Passed Failed Wall time
================================================== ===== ====== ====== ===========
``make test-macro-all MACRO_ALL_BUILDS=small``     60    60     0      33 min 33 s
``make test-macro-all MACRO_ALL_BUILDS=large``     51    51     0      33 min 38 s
================================================== ===== ====== ====== ===========

3.3 Min-Sum Accuracy
~~~~~~~~~~~~~~~~~~~~

The fixed-point min-sum decoder of the reference model is compared with a
floating-point sum-product decoder on the same soft reads. The requirement is
that at two operating points where the floating frame error rate lies between
0.01 and 0.1, the min-sum frame error rate is at most twice it, over 2,000
codewords each. A frame error is a failed decode or decisions that differ from
the sent codeword.

``scripts/accuracy.py`` encodes random codewords with the code table and checks
H x = 0 for each. The threshold voltage of a bit is Gaussian with mean +1 for a
zero and -1 for a one and standard deviation sigma. The bit is read at 0
(plane 0), +d (plane 1) and -d (plane 2), and a read gives 1 below its
threshold, so only the soft codes 0, 2, 3 and 7 occur. The read spacing d is a
choice of the operating point (``ACC_DELTA``, 0.3 by default). Both decoders
take the soft codes of one case file, so they see the same codewords and the
same reads.

The floating decoder uses a flooding schedule with at most 50 iterations,
stops on a zero syndrome, and takes the exact LLR of each code, which is the
log of the ratio of the probabilities of its voltage region for a zero and for
a one. The min-sum table holds +S for code 0, +W for code 2, -W for code 3 and
-S for code 7, with zero for the codes that cannot occur. The magnitudes S and
W (``ACC_TABLE``, 15 and 4) and the offset (``ACC_OFFSET``, 0) are register
settings, and the iteration limit is 20. S and W are the exact LLRs at about
2 / ln 2 steps a nat (16.4 clipped to 15, and 3.7), the step of the log-sum of
section 7.2 of the functional specification. The script prints the exact LLRs
and the table of each point.

The min-sum results come from ``eu_ref_ms`` in the Verilator bench
``dv/accuracy/tb_accuracy.sv``, which reads a case file and writes one result
line a codeword. An integer NumPy port of section 7.2 of the functional
specification decodes the codewords of ``accuracy_check`` and the first 20 of
each point of ``make accuracy`` again, and must agree with the model on
success, iterations, corrected bits and decisions. The port reports zero
corrected bits for a failed decode, as the model does. The case file is plain
text, as the following table shows.

============== ===============================================================
Line           Contents
============== ===============================================================
First          ``table v0 v1 v2 v3 v4 v5 v6 v7 offset O max_iter M``, decimal,
               with v signed
Each further   ``cw n codes sent``, where codes is 37,120 characters ``0`` to
               ``7`` (character i is the soft code of codeword bit i) and sent is
               9,280 hex characters (character j holds bits 4j to 4j + 3, bit 4j
               in its least significant bit)
Result         ``cw n ok iterations corrected match decisions``, with the
               decisions in the format of sent
============== ===============================================================

``make accuracy`` leaves the first 20 codewords of each point in
``build/accuracy/run/s<sigma>_sample.cases`` for benches that take
``+CASES=<file>``. It runs at most ``ACC_JOBS`` (3) model and floating shards
at once. The floating results do not depend on the min-sum settings, so they
are kept in ``build/accuracy/float`` with a CRC of each codeword's codes and
bits, and a shard whose codewords are all there takes them from that cache.
``scripts/accuracy.py floats`` fills the cache for the points of a run, given
the same ``--sigma`` and ``--seeds``.

The codewords and reads of each point are drawn from a seed of its own
(``ACC_SEEDS``, one for each sigma of ``ACC_SIGMA``), and screening in the
NumPy port draws from a separate seed (``ACC_SCREEN_SEED``, used by ``make
accuracy-screen``). The seeds are set in ``dv/accuracy/accuracy.mk`` before a
run, and a seed that has measured one rule is never used to measure another,
so a rule is never chosen on the codewords that measure it.
``scripts/accuracy.py run`` refuses seeds that repeat or that equal the
screening seed. The results measured by ``make accuracy`` with the rule of
section 7.2 of the functional specification, the layers in the order of
``LAYER_ORDER`` (section 3.3.3), d = 0.3, S = 15, W = 4, offset 0 and seeds
103 and 104 are given in the following table.

===== ===== ==== ========= ============ ============ ===== ====== ======
Sigma d     Seed Codewords Floating FER Min-sum FER  Ratio Target Result
===== ===== ==== ========= ============ ============ ===== ====== ======
0.476 0.3   103  2,000     0.0240 (48)  0.0455 (91)  1.90  2      PASS
0.478 0.3   104  2,000     0.0545 (109) 0.1205 (241) 2.21  2      FAIL
===== ===== ==== ========= ============ ============ ===== ====== ======

The run took 1,985 s with ``ACC_JOBS=2``, of which 1,705 s went to the
model and floating shards, and its own check found no difference between the
model and the NumPy port on the 20 sample codewords of each point. The
earlier run of the row order on seeds 101 and 102 (section 3.3.1) took
4,566 s with ``ACC_JOBS=2`` on the shared machine, whose load average stood
between 8 and 49 on its 8 cores, and its sample check also found no
difference. The NumPy port was not run over the whole shards of either run,
because at that load it decoded about one codeword in two seconds. At sigma
0.476 the floating decoder fails 30 codewords of seed 101 against 47 of
seed 1 and 48 of seed 103, about two standard deviations of counts of that
size apart, and the ratio moves with it.

The points were found with ``scripts/accuracy.py sweep`` on 200 codewords a
point, which gave a floating FER of 0 at sigma 0.470 and 0.4725, 0.010 at
0.475 and 0.045 at 0.4775. The floating FER rises from 0 to 0.06 between sigma
0.4725 and 0.478 (about 0.1 dB), so a loss of a few hundredths of a dB already
costs more than the allowed factor of 2.

3.3.1 Measurement log
'''''''''''''''''''''

Every measurement of ``make accuracy`` is given in the following table, each
over 2,000 codewords at d = 0.3 with the limit of 20 iterations. "Previous"
is the offset min-sum of the two minima with posteriors rebuilt from the
6-bit variable message, and "log-sum" is the rule of section 7.2 of the
functional specification. "Rows" decodes the layers in row order, and
"Shared" in the most-shared order of section 3.3.3, which ``LAYER_ORDER`` of
``eu_code_pkg`` now holds. The first three runs used seeds 1 and 2, and the
log-sum rule was screened on the same codewords (section 3.3.2), so its
figures on those seeds are biased. A new rule or table is measured on seeds
that no earlier row holds.

======== ====== ===== == ===== ==== ======== ======== ===== ======
Rule     Layers S, W  O  Sigma Seed Floating Min-sum  Ratio Result
                                    errors   errors
======== ====== ===== == ===== ==== ======== ======== ===== ======
Previous Rows   9, 2  1  0.476 1    47       667      14.2  FAIL
Previous Rows   9, 2  1  0.478 2    118      978      8.3   FAIL
Previous Rows   8, 2  1  0.476 1    47       552      11.7  FAIL
Previous Rows   8, 2  1  0.478 2    118      978      8.3   FAIL
Log-sum  Rows   15, 4 0  0.476 1    47       85       1.81  PASS
Log-sum  Rows   15, 4 0  0.478 2    118      269      2.28  FAIL
Log-sum  Rows   15, 4 0  0.476 101  30       91       3.03  FAIL
Log-sum  Rows   15, 4 0  0.478 102  132      270      2.05  FAIL
Log-sum  Shared 15, 4 0  0.476 103  48       91       1.90  PASS
Log-sum  Shared 15, 4 0  0.478 104  109      241      2.21  FAIL
======== ====== ===== == ===== ==== ======== ======== ===== ======

The model and the NumPy port agreed on every one of the 4,000 codewords of
the log-sum run on seeds 1 and 2 (``scripts/accuracy.py compare`` on each
shard).

3.3.2 Check-node rule screening on seeds 1 and 2
''''''''''''''''''''''''''''''''''''''''''''''''

The check-node rule was screened on the codewords of the earlier measurement
(seed 1 at sigma 0.476 and seed 2 at sigma 0.478, d = 0.3), which the same
rule was then measured on, so its figures on those seeds are biased. Candidate
rules were decoded with the NumPy port (``scripts/accuracy.py search``),
eight codewords to a NumPy call. The port options are described by the
``Rule`` class of the script. Options that are not part of section 7.2 exist
for screening only and do not describe ``eu_ms``. Every command below takes
``search --sigma 0.476 --seed 1 --delta 0.3`` with the codeword count of its group and
``--strong S --weak W --offsets O``. A first pass used the first 200 or 400
codewords, and only the last group ran over all 2,000. The floating decoder
fails 8 of the first 200, 14 of the first 400 and 47 of the 2,000 codewords,
so the target is at most 16, 28 and 94 frame errors. The results are given in
the following table, where "wide" means that the posterior is rebuilt from the
8-bit extrinsic value instead of the 6-bit variable message.

========= ================================================================ ===== == ====== ==================================================
Codewords Candidate                                                        S, W  O  Errors ``--rule``
========= ================================================================ ===== == ====== ==================================================
400       Offset min-sum, previous rule                                    8, 2  1  97     none
400       Offset min-sum                                                   8, 2  0  400    none
400       Offset min-sum                                                   8, 2  2  400    none
200       Offset min-sum, previous rule                                    8, 2  1  50     none
200       Gap offset, 1 more when min2 = min1                              8, 2  1  42     ``gap0 1``
200       Gap offset, 1 more when min2 - min1 <= 1                         8, 2  1  47     ``gap0 1 gap1 1``
200       Gap offset, and for the first edge from min3                     8, 2  1  55     ``gap0 1 third 1``
200       Near count, 1 more with 3 or more inputs at min1 or min1 + 1     8, 2  1  32     ``near 3 near_extra 1``
200       Near count, 1 more with 4 or more                                8, 2  1  32     ``near 4 near_extra 1``
200       Iteration offset, 2 in iterations 1 to 5                         8, 2  1  65     ``early 1 early_iters 5``
200       Iteration offset, 1 in iterations 1 to 5                         8, 2  2  177    ``early -1 early_iters 5``
200       Scaling m - (m >> 1)                                             8, 2  0  110    ``shift 1``
200       Scaling m - (m >> 2)                                             8, 2  0  101    ``shift 2``
200       Scaling m - (m >> 2) - (m >> 3)                                  8, 2  0  103    ``shift 2 shift2 3``
200       Scaling m - (m >> 2), then offset                                8, 2  1  58     ``shift 2``
200       Scaling m - (m >> 3), then offset                                8, 2  1  44     ``shift 3``
200       Log2 of the count at each minimum                                8, 2  0  143    ``count 1``
200       Weighted count, 1 step                                           8, 2  0  78     ``count 1 frac 1``
200       Weighted count, 1 step, rounded                                  8, 2  0  35     ``count 1 frac 1 round 1``
200       Weighted count, 2 steps                                          8, 2  0  53     ``count 1 frac 2``
200       Weighted count, 2 steps, rounded                                 8, 2  0  35     ``count 1 frac 2 round 1``
200       Weighted count, 3 steps, rounded                                 8, 2  0  23     ``count 1 frac 3 round 1``
200       The same, own weight left out (state grows)                      8, 2  0  27     ``count 1 frac 3 round 1 exclude 1``
200       The same as 3 steps, wide                                        8, 2  0  17     ``count 1 frac 3 round 1 wide 1``
200       Half-bit count, 3 steps, rounded                                 15, 3 0  144    ``count 1 frac 3 round 1 half 1``
200       Half-bit count, 3 steps, rounded                                 15, 4 0  146    ``count 1 frac 3 round 1 half 1``
200       Exact sum-product per edge (analysis)                            7, 2  0  22     ``ideal 1230``
200       Exact sum-product per edge (analysis)                            8, 2  0  18     ``ideal 1443``
200       Exact sum-product per edge (analysis)                            10, 2 0  48     ``ideal 1760``
200       Exact sum-product per edge (analysis)                            12, 3 0  109    ``ideal 2110``
200       Exact sum-product per edge (analysis)                            15, 4 0  140    ``ideal 2640``
200       Exact sum-product per edge, wide (analysis)                      8, 2  0  12     ``ideal 1443 wide 1``
200       Exact sum-product per edge, wide (analysis)                      15, 4 0  9      ``ideal 2640 wide 1``
200       Offset min-sum, wide                                             15, 4 1  77     ``wide 1``
200       Offset min-sum, wide                                             15, 4 2  43     ``wide 1``
200       Offset min-sum, wide                                             15, 4 3  124    ``wide 1``
200       Scaling m - (m >> 2), wide                                       15, 4 0  44     ``wide 1 shift 2``
200       Scaling m - (m >> 2), then offset, wide                          15, 4 1  21     ``wide 1 shift 2``
200       Half-bit count, 1 step, rounded, wide                            15, 4 0  37     ``count 1 frac 1 round 1 half 1 wide 1``
200       Half-bit count, 2 steps, rounded, wide                           15, 4 0  17     ``count 1 frac 2 round 1 half 1 wide 1``
200       Half-bit count, 3 steps, wide                                    15, 4 0  17     ``count 1 frac 3 half 1 wide 1``
200       Half-bit count, 3 steps, rounded, wide                           15, 4 0  15     ``count 1 frac 3 round 1 half 1 wide 1``
200       Half-bit count, 4 steps, rounded, wide                           15, 4 0  13     ``count 1 frac 4 round 1 half 1 wide 1``
200       Half-bit count, 3 steps, own weight out, wide                    15, 4 0  10     ``count 1 frac 3 round 1 half 1 wide 1 exclude 1``
200       Half-bit count, 3 steps, one count set, wide                     15, 4 0  28     ``count 1 frac 3 round 1 half 1 wide 1 single 1``
200       Half-bit count, 2 steps, one count set, wide                     15, 4 0  44     ``count 1 frac 2 round 1 half 1 wide 1 single 1``
200       Log-sum                                                          15, 4 0  119    ``linear 39``
200       Log-sum                                                          15, 3 0  124    ``linear 39``
200       Log-sum, wide                                                    15, 3 0  26     ``linear 39 wide 1``
200       Log-sum, wide                                                    15, 4 0  16     ``linear 39 wide 1``
2,000     Half-bit count, 3 steps, rounded, wide                           15, 4 0  113    ``count 1 frac 3 round 1 half 1 wide 1``
2,000     Half-bit count, 4 steps, rounded, wide                           15, 4 0  119    ``count 1 frac 4 round 1 half 1 wide 1``
2,000     Half-bit count, 3 steps, own weight out, wide                    15, 4 0  93     ``count 1 frac 3 round 1 half 1 wide 1 exclude 1``
2,000     Log-sum, wide                                                    15, 4 0  161    ``linear 39 wide 1``
2,000     Log-sum, wide, equal minima take the first edge's value          15, 4 0  164    ``linear 39 wide 1 tie 1``
2,000     The same, offset -1                                              15, 4 -1 178    ``linear 39 wide 1 tie 1``
2,000     Log-sum, wide, own weight out on every edge (state grows)        15, 4 0  88     ``linear 39 wide 1 exclude 1``
2,000     The same, offset -1                                              15, 4 -1 239    ``linear 39 wide 1 exclude 1``
2,000     Log-sum, wide, second weight out on every other edge             15, 4 0  217    ``linear 39 wide 1 second 1``
2,000     Log-sum, wide, own weight out on the first two edges (specified) 15, 4 0  85     ``linear 39 wide 1 second 2``
2,000     The same                                                         14, 4 0  212    ``linear 39 wide 1 second 2``
2,000     The same                                                         15, 4 1  1,066  ``linear 39 wide 1 second 2``
2,000     The same                                                         14, 4 1  1,898  ``linear 39 wide 1 second 2``
========= ================================================================ ===== == ====== ==================================================

At sigma 0.478 (``--seed 2``, 2,000 codewords) the specified rule gives 300
frame errors with W = 3 and 533 with W = 5, against 269 with W = 4.

Three findings set the rule. First, offset and normalised corrections of the
two minima cannot represent a check of 34 or 35 inputs, whose output falls
with the number of inputs near the minimum (by about ln n for n equal inputs).
A log-sum of the inputs, in steps of a half bit, follows it, and leaving out
the edge's own weight matters for the two edges nearest the minimum. Second,
even an exact sum-product check node (``ideal``) loses to the 6-bit
saturation of the posterior path once the table is scaled up (140 errors of
200 at S = 15), and rebuilding the posterior from the 8-bit extrinsic value
removes that loss (9 errors of 200). Third, the log-sum needs the finer table
scale, because at 1 / ln 2 steps a nat a half-bit step does not exist.

3.3.3 Schedule and table screening on seed 500
''''''''''''''''''''''''''''''''''''''''''''''

A second pass screened the layer order of the schedule and the LLR table
magnitudes, with the widths of section 7.2 of the functional specification,
the log-sum rule, offset 0 and the limit of 20 iterations. It ran in the NumPy
port on the screening seed 500 only (``make accuracy-screen``, which passes
``ACC_SCREEN`` to ``scripts/accuracy.py search``). The ``--order`` option of
``search`` and ``diagnose`` takes the 16 rows in the order the layers are
decoded, and exists for screening. Without it the port takes the order of
``LAYER_ORDER`` of ``eu_code_pkg``. The candidates and codewords
were fixed before the pass and kept small, because the machine was shared
with a layout run and other builds and ran well over its cores. Six
candidates were decoded on the first 200 codewords of sigma 0.478: the row
order and three other layer orders with S = 15 and W = 4, and the tables 15/3
and 15/5 in row order. A candidate that reached a ratio of at most 2 with fewer
errors than the row order would then have been decoded on the same codewords
of sigma 0.476, and adopted only without a worse result there. An adopted
table would then be measured by ``make accuracy`` on seeds of its own, and an
adopted layer order would change the generated schedule of ``eu_code_pkg``
and its tables.

The layer orders are given in the following table. "Most shared" starts at
row 0 and takes next the unused row that shares the most columns with the
last one.

============= ===============================================
Order         Layers
============= ===============================================
Rows          0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15
Reversed      15 14 13 12 11 10 9 8 7 6 5 4 3 2 1 0
Bit-reversed  0 8 4 12 2 10 6 14 1 9 5 13 3 11 7 15
Most shared   0 8 1 7 6 9 10 4 12 5 11 14 2 3 13 15
============= ===============================================

Each group ran as ``make accuracy-screen ACC_SIGMA=0.478 ACC_CODEWORDS=200``
with the orders (``--order``) or the tables (``--strong 15 --weak 3 5``) in
``ACC_SCREEN``. The results on the first 200 codewords of sigma 0.478 of seed
500, of which the floating decoder fails 15, are given in the following
table.

============= ===== ============ =====
Order         S, W  Frame errors Ratio
============= ===== ============ =====
Most shared   15, 4 30           2.00
Reversed      15, 4 31           2.07
Bit-reversed  15, 4 32           2.13
Rows          15, 4 35           2.33
Rows          15, 3 38           2.53
Rows          15, 5 56           3.73
============= ===== ============ =====

Neither table closes the gap, so S = 15 and W = 4 stay. The most-shared order
reaches a ratio of exactly 2 with 5 frame errors fewer than the row order,
which is well within the spread of counts of about 30. On the first 200
codewords of sigma 0.476 of seed 500 the floating decoder fails 2, and both
the row order and the most-shared order fail 11 (ratio 5.50), so the order
is not worse there. By the rule set before the pass the most-shared order
closes the gap on the screening seed. It is generated into the schedule of
``eu_code_pkg`` (``LAYER_ORDER``) with its write order and stall figures
(functional specification, section 7.4), and ``make accuracy`` measured it
on the seeds 103 and 104, which were fixed in ``dv/accuracy/accuracy.mk``
before the run and have measured no other rule (section 3.3.1). It meets the
target at sigma 0.476 (ratio 1.90) and misses it at 0.478 (ratio 2.21). By
the rule set for this pass no further screening follows, and the miss is a
listed known issue (section 5).

3.3.4 Failed frames
'''''''''''''''''''

``scripts/accuracy.py diagnose`` decodes one point with the NumPy port, lets
the failed frames run on past the limit, and records the unsatisfied checks
after every iteration. Its ``--msg-limit``, ``--post-limit`` and
``--float-offset`` options change the saturation or decode without
quantisation, and the same limits and ``--cap`` apply to ``search``. They
exist for analysis only and do not describe ``eu_ms``.

The results of the specified rule (S = 15, W = 4, offset 0) on the first 400
codewords of sigma 0.478 of the earlier measurement (``search --sigma 0.478
--seed 2 --codewords 400``) are given in the following table. The floating decoder
fails 25 of them.

================================================== ============
Decoder on the first 400 codewords of sigma 0.478  Frame errors
================================================== ============
Specified rule, 20 iterations                      55
Specified rule, 40 iterations (``--cap 40``)       30
Exact sum-product per edge, wide, 20 iterations    46
================================================== ============

Doubling the iteration limit removes 25 of the 30 frame errors above the
floating decoder, and an exact check node at 20 iterations removes 9, so the
iteration limit sets most of the remaining gap at sigma 0.478.

The failed frames of the measurement on seed 102 (layers in row order) were
analysed on its first 200 codewords of sigma 0.478 (``diagnose --sigma 0.478
--seed 102 --codewords 200 --cap 40`` with ``--table 15 4 --offset 0``), where the
floating decoder fails 15 codewords, as the following table shows. The run
took 506 s on one core of the loaded machine.

=============================================== ============
Specified rule, first 200 codewords of seed 102 Frame errors
=============================================== ============
20 iterations                                   26
30 iterations (analysis)                        21
40 iterations (analysis)                        18
=============================================== ============

No failed frame converged to a wrong codeword. At the limit of 20 iterations
the 26 failed frames still leave 26 to 548 checks unsatisfied (median 374),
none of them 10 or fewer, so they are not near misses that end in a trapping
set. The floating decoder decodes 11 of them. Twice the iteration limit
removes 8 of the 11 frame errors above the floating decoder, which agrees
with the analysis on seed 2 that the limit of 20 iterations sets most of the
gap.

3.4 Formal Proofs
~~~~~~~~~~~~~~~~~

``make formal`` runs the SymbiYosys proofs of the following table at reduced
sizes, in parallel, with the results under ``$(BUILD)/formal``. Each proof has
a harness under ``dv/formal/<unit>/`` that drives the module from free inputs
and restricts them only by the environment rules of the table. Reset is held
for the first four cycles and for at least four cycles whenever it is asserted
later, as the interface description requires. Every proof is a full proof by
``abc pdr``, so no depth applies, except ``rec_arb_owed``, which is a full
proof by k-induction of depth 2 (SymbiYosys ``smtbmc`` with Yices) held by the
strengthening invariant given in its row.

Order and loss are checked on one symbolic word, picked at its push by a free
input. The word counts the words ahead of it and must leave at exactly that
place with its data, and a pop is never allowed with nothing held. Because
any word can be picked, the output sequence equals the input sequence, with
nothing lost, duplicated or reordered.

Every ``.sby`` file also has a cover task of depth 24, which must reach every
cover statement of its harness (a full queue, the longest wait, a deferred
free, a re-read after a write-back, a tie of two claims, a forced sweep), so
that a proof cannot pass on an environment that never reaches its cases. The
summary fails on a failed, errored, timed-out or undecided run, on a proof
without assertions and on an unreached cover statement. Each property is also
asserted as concurrent SVA in the bound checker of the module, and the
environment rules are asserted there too, so simulation checks both the
properties and the assumptions against the real neighbours. Simulation leaves
out the quiet inputs during reset, the reset length, and the die, block and
record fields of a waiting record client, which are checked only where they
reach the server port.

.. list-table::
   :header-rows: 1
   :widths: 14 18 42 26

   * - Proof
     - Module and sizes
     - Properties
     - Environment rules
   * - ``fifo_flop``
     - ``eu_fifo`` (flop form), WIDTH 4, DEPTH 3
     - Words leave in order with their data, nothing lost or duplicated.
       ``count`` equals the words held and ``out_valid`` is set exactly when
       a word is held. The output holds while stalled.
     - None
   * - ``fifo_ram``
     - ``eu_fifo_ram``, WIDTH 4, DEPTH 5
     - The same as ``fifo_flop``
     - None
   * - ``fifo_head``
     - ``eu_fifo_head``, WIDTH 4, DEPTH 3
     - The same as ``fifo_flop``, and ``next_valid`` and ``next_data`` equal
       the valid and the head of the following cycle
     - None
   * - ``skid``
     - ``eu_skid``, WIDTH 4
     - The same as ``fifo_flop``, with ``in_ready`` set exactly when fewer
       than two words are held
     - None
   * - ``rr_arb``
     - ``eu_rr_arb``, N 4
     - The grant is one-hot, goes only to a requester, is present whenever a
       request is, and matches ``gnt_idx``. A held request is passed over by
       at most N - 1 takes.
     - ``take`` only with a grant
   * - ``owner_lock``
     - ``eu_owner_lock``, N 3
     - The selection is one-hot and matches ``sel_idx``. An owner keeps the
       link from its first selection to its release, also while its request
       is low. A held request sees at most N - 1 new owners.
     - ``release_now`` only with a selected request
   * - ``rec_arb``
     - ``eu_rec_arb``, at its only size (two clients)
     - Each client's requests reach the server in its own order with their
       operation and id, and no later request of the other client goes first
       (the first client first in a shared cycle). A stalled request holds at
       the server port. Every response goes to exactly the client that asked,
       one cycle after the server gives it. The count of answers owed is
       proved in ``rec_arb_owed``.
     - Clients hold a request until it is taken and keep the route bit of
       its id at zero. The server answers only operations it took.
   * - ``rec_arb_owed``
     - ``eu_rec_arb``, at its only size (two clients)
     - A client receives a response only for an operation it asked for and
       has not yet been answered, reads and flushes counted apart. It is a
       full proof by k-induction of depth 2 (``smtbmc``, Yices), which holds
       by the invariant that each client count equals the server count
       of that client plus the answered requests of that client in its slice
       head and skid entry, in the request register and in the response
       register, compared without wrap, and that a response held in the
       register is for an answered operation.
     - Those of ``rec_arb``, and a client asks for an answer only while its
       count of that kind (JOB_W + 2 bits) is below its maximum, because a
       count would otherwise wrap after 1,024 unanswered requests and the
       two counts would no longer agree.
   * - ``slice_pair``
     - ``eu_slice_pair``, WIDTH 3
     - A tracked word leaves its slice whole and in order, and its count of
       older words of the other port equals the words of that port handed
       over before it (port 0 first in a shared cycle) and still held. Ready
       is the slice not full.
     - None
   * - ``seq_disp``
     - ``eu_seq_disp``, 4 jobs, WIDTH 9, DEPTH 3
     - Entries reach the head in order. Each leaves the head once, either
       to the decoder register or as a drop taken by the job table, and a
       drop is asked for exactly when the head job has ended. Kept entries
       reach the decoder in order, and the output holds while stalled.
     - ``drop_take`` only with ``drop_req``
   * - ``ingress_pool``
     - ``eu_ingress_pool``, 2 normal, 2 soft and 2 rebuild slots
     - Every slot is exactly one of free, held, or freed and waiting for its
       sensing pair to close, so it is freed once and never held twice. A
       binding always finds a free slot. The free slots of each pool equal
       the credits owed, counted, on the wire and unspent.
     - Binding only with an unspent credit of the pool, a pair opened only
       by a soft binding and closed only while open, frees only of held
       slots, and no slot named by two frees of one cycle
   * - ``rec_mshr``
     - ``eu_rec_mshr``, 4 MSHRs, 2-bit rows
     - At most one read and one write-back burst is in flight for an entry,
       and an entry waits for its read or B response exactly while its burst
       is in flight, so each miss is answered once. A write-back joined by a
       merge is read again after its B response. AR and AW hold while
       stalled, and free and busy entries add up to the MSHR count.
     - Allocation only with a free entry and of one kind, merges only into
       busy entries, fills taken only when offered and ended only when
       taken, responses only for bursts in flight
   * - ``rec_wait``
     - ``eu_rec_wait``, 4 waiters, 4 MSHRs
     - Free and live waiters add up to the waiter count. One waiter, picked
       at its allocation by a free input, keeps its fields until it is
       answered exactly once, on its own port, with its record (the update
       composed before it arrived applied to the fill of its miss) and its
       error flag. A fill makes every waiter of its miss ready. A ready
       waiter sees at most WAITERS - 1 answers to others on its port, a
       port with a ready waiter answers in every cycle without a flush
       answer, and a flush answer leaves in the cycle after its flush ends.
     - Allocation only with a free waiter and only for reads, and never for
       a miss in the cycle it is filled
   * - ``out_gate``
     - ``eu_out_gate``, 4 jobs, 3 claim ports
     - A claim wins exactly when no earlier claim of its job since the last
       clear and no lower port of the same cycle holds the job, so every
       job has exactly one winning claim between clears once it is claimed.
       A clear takes effect ahead of a claim of the same cycle, and the
       completed bits equal the jobs claimed since their clears.
     - None
   * - ``out_dup``
     - ``eu_out``, 4 jobs, 2 sections, with the claim ports cut free
     - The properties of ``out_gate`` on the gate instance of ``eu_out``.
       Every dropped claim raises exactly one ``dup_claim`` event and no
       event comes without one, because the dropped claims not yet reported
       equal the backlog plus the event bit. An event is raised in the cycle
       after a claim is dropped and in every cycle while reports wait, and
       the backlog stays below six.
     - A claim is dropped only while the backlog plus the claims dropped in
       that cycle is at most six
   * - ``res_merge``
     - ``eu_res_merge``, 3 sources
     - Ready goes only to the owner, and every merged transfer is exactly
       one transfer of the owner with its header, data and last bit. A
       source keeps the link from its header to its last beat, so results
       never interleave and the merged stream opens every result with a
       header. A waiting source sees at most N - 1 other results start.
     - A source opens every result with a header, a failure header being
       its own last beat
   * - ``bulk_share``
     - ``eu_bulk_share`` with its ``eu_bulk_core``, 3 clients
     - A client's grant is high exactly while its slice holds fewer than two
       requests. The store takes one request a cycle, from the owner's slice
       head and with its fields, and a client keeps the port from its first
       read to the one marked last. Each answer of the store reaches, one
       cycle later and with its data, exactly the client whose read it
       answers in request order. The data is checked on one lane, chosen
       freely and then held, so every lane is covered. A waiting client sees
       at most N - 1 other transfers start.
     - The store takes a read only while fewer than SLOT_RD_LAT + 2 are open
       or one is answered in the same cycle, and answers open reads in
       request order after any delay
   * - ``seq_sweep``
     - ``eu_seq``, 4 jobs, 2 dies, 1 accumulator
     - The sweep pointer moves at least once in every four cycles with room
       in the end queue, the hold count stays within SWEEP_HOLD, and a
       sweep held off for SWEEP_HOLD cycles takes the job table.
     - None, with the sources named below cut free

The ``seq_sweep`` proof elaborates the whole of ``eu_seq`` and cuts the sweep
logic out with Yosys cut points. The wanted flag of the job under the pointer,
the end-queue room, the pulse and head-of-queue busy flag, and the note,
rebuild and admission takes become free signals, so the proof covers every
traffic these can show, including traffic the job table cannot produce. The
interval is therefore proved for the sweep pointer, hold count and arbiter
terms of the RTL as they stand, and the rest of ``eu_seq`` is not proved
by it.

The ``out_dup`` proof elaborates the whole of ``eu_out`` in the same way and
cuts free the three claim ports and the other event sources (the decoder
events, ``host_done`` and the host status), so the rest of ``eu_out`` drops out
before the memories are mapped. The gate instance and the dropped-claim
backlog are therefore proved as they stand in the RTL for any claim traffic.
The environment rule keeps the 3-bit backlog from wrapping. It is not asserted
in that form in simulation, but a cycle that broke it would fail
``a_dup_backlog`` (backlog below six) or ``a_dup_counted`` of the ``eu_out``
checker. The ``out_gate`` proof remains as the proof of ``eu_out_gate`` on its
own ports. The environment rule of ``rec_wait``
holds in ``eu_rec`` because a fill and a lookup are both operations of the
same pipeline stage, and the ``eu_rec_wait`` checker asserts it. The checker
assertions of the ``out_gate``, ``out_dup``, ``bulk_share``, ``rec_wait``,
``seq_sweep`` and ``res_merge`` proofs are compiled into the unit tests of their modules
(``out_smoke``, ``out_smoke_small``, ``llr_smoke``, ``xor_unit``, ``rec_unit``,
``rec_unit_small``, ``seq_kinds``) and into every top-level
test of both builds, and they held in every one of them in the fresh-clone CI
run of commit 2fbc1de.

All 34 runs (seventeen proofs, seventeen cover tasks) passed in ``make
formal`` of the fresh-clone CI run of commit 629b576, the ``fifo_head`` proof
and its cover task among them. The longest proofs, ``res_merge``, ``rec_wait`` and
``rec_arb``, took 59 s, 49 s and 48 s beside ``make test``, and
``rec_arb_owed`` took 5 s. In a later fresh-clone run beside the gate-level
runs of section 3.6.1, with more than twice as many busy processes as cores,
``bulk_share`` reached the limit of 180 s a run and failed, so the limit is
600 s (``FORMAL_TIMEOUT``). A run that reaches it fails. The harnesses take their reset
and stall blocks from ``dv/formal/eu_formal_common.svh``.

The ``out_dup`` proof and its cover task were added after that run, so ``make
formal`` now holds 36 runs. Run on their own at nice 10 beside the layout
queue (``make formal-out_dup_prove`` and ``make formal-out_dup_cover``), the
proof passed with its 16 assertions in 6 s and the cover task reached its five
cover statements in 7 s. Three faults planted in a copy of the tree were each
caught by the proof: the status port left out of the dropped-claim sum, a
backlog that is not drained while it holds one report, and a clear that no
longer frees a claim of its own cycle. The other 34 runs were not repeated.

3.4.1 Proofs at Larger Sizes
''''''''''''''''''''''''''''

``make formal-full`` runs the proofs again at the larger sizes of
``dv/formal/full.tsv``, which is not part of CI. Each run takes the harness and
script of its proof with the parameters of its row and the prove task only, so
the cover tasks are not repeated. Two runs go at a time
(``FORMAL_FULL_JOBS``), each with a wall-clock limit of 600 s
(``FORMAL_FULL_TIMEOUT``) and an address-space cap of 3 GB
(``FORMAL_FULL_MEMORY``). A run that times out, is undecided, errors, holds no
assertion or peaks above 3 GB fails, and the summary under
``$(BUILD)/formal_full`` fails when any run fails.

The following table gives the runs of one ``nice -n 10 make formal-full``
beside the layout queue and a gate-level simulation, with more than twice as
many busy processes as cores. The last two rows were added after it and run on
their own with ``make formal-full-<run>``, still at most two runs at a time.
The time is the wall-clock time of the run and the memory is its peak resident
size (``/usr/bin/time -v``), which is not known for a run stopped by the time
limit. A parameter not named keeps the value of the reduced proof.

.. list-table::
   :header-rows: 1
   :widths: 16 30 18 12 12 12

   * - Run
     - Parameters
     - Mode and depth
     - Result
     - Time
     - Memory
   * - ``fifo_flop_d8``
     - WIDTH 8, DEPTH 8
     - Full (``abc pdr``)
     - Passed
     - 62 s
     - 89 MB
   * - ``fifo_ram_d32``
     - WIDTH 8, DEPTH 32
     - Full (``abc pdr``)
     - Timed out
     - 600 s
     - -
   * - ``fifo_head_d8``
     - WIDTH 8, DEPTH 8
     - Full (``abc pdr``)
     - Passed
     - 67 s
     - 90 MB
   * - ``skid_w32``
     - WIDTH 32
     - Full (``abc pdr``)
     - Passed
     - 3 s
     - 38 MB
   * - ``owner_lock_n4``
     - N 4
     - Full (``abc pdr``)
     - Passed
     - 2 s
     - 38 MB
   * - ``res_merge_n4``
     - N 4
     - Full (``abc pdr``)
     - Passed
     - 91 s
     - 83 MB
   * - ``slice_pair_w16``
     - WIDTH 16
     - Full (``abc pdr``)
     - Passed
     - 5 s
     - 39 MB
   * - ``seq_disp_j16``
     - NUM_JOBS 16, DEPTH 8
     - Full (``abc pdr``)
     - Passed
     - 315 s
     - 112 MB
   * - ``out_gate_j64``
     - NUM_JOBS 64
     - Full (``abc pdr``)
     - Passed
     - 79 s
     - 211 MB
   * - ``out_dup_j64``
     - NUM_JOBS 64, NUM_SECTIONS 2
     - Full (``abc pdr``)
     - Passed
     - 81 s
     - 217 MB
   * - ``ingress_pool_small``
     - NORMAL_SLOTS 10, SOFT_SLOTS 2, REBUILD_SLOTS 4
     - Full (``abc pdr``)
     - Timed out
     - 600 s
     - -
   * - ``rec_mshr_m16``
     - MSHRS 16
     - Full (``abc pdr``)
     - Passed
     - 18 s
     - 66 MB
   * - ``rec_wait_w8``
     - WAITERS 8, MSHRS 8
     - Full (``abc pdr``)
     - Passed
     - 167 s
     - 97 MB
   * - ``seq_sweep_j16``
     - NUM_JOBS 16, NUM_DIES 8
     - Full (``abc pdr``)
     - Passed
     - 4 s
     - 54 MB
   * - ``rr_arb_n64``
     - N 64
     - Full (``abc pdr``)
     - Timed out
     - 600 s
     - -
   * - ``out_gate_j256``
     - NUM_JOBS 256
     - Full (``abc pdr``)
     - Timed out
     - 600 s
     - -
   * - ``out_dup_j256``
     - NUM_JOBS 256, NUM_SECTIONS 4
     - Full (``abc pdr``)
     - Timed out
     - 600 s
     - -
   * - ``rec_wait_w16``
     - WAITERS 16, MSHRS 16
     - Bounded, depth 20 (``smtbmc``, Yices)
     - Passed
     - 182 s
     - 85 MB
   * - ``seq_sweep_j64``
     - NUM_JOBS 64, NUM_DIES 32
     - Full (``abc pdr``)
     - Passed
     - 7 s
     - 63 MB
   * - ``ingress_pool_large``
     - NORMAL_SLOTS 48, SOFT_SLOTS 8, REBUILD_SLOTS 8
     - Full (``abc pdr``)
     - Timed out
     - 600 s
     - -
   * - ``out_dup_j256_bmc``
     - NUM_JOBS 256, NUM_SECTIONS 4
     - Bounded, depth 16 (``abc bmc3``)
     - Timed out
     - 600 s
     - -
   * - ``fifo_ram_d16``
     - WIDTH 8, DEPTH 16
     - Full (``abc pdr``)
     - Timed out
     - 600 s
     - -

The sizes of the small build are proved in full for the completion gate with
its dropped-claim count (64 jobs, 2 sections) and for the sweep interval of
``eu_seq`` (64 jobs, 32 dies, one accumulator). ``res_merge`` at four sources
and ``owner_lock`` at four are the sizes of the large build, and ``rec_mshr``
holds at the 16 MSHRs of both builds with its row and set fields still reduced.
``rec_wait`` at its own 16 waiters and 16 MSHRs is bounded at depth 20 only,
and closes in full at 8 and 8. The gate at the 256 jobs of the large build,
``rr_arb`` at 64 dies, the slot pools of either build and the RAM FIFO at 16
and 32 words (the clean notice queue of ``eu_out`` holds 32) did not close
within the limit, and the bounded run of the gate with its count at 256 jobs
reached only step 5 of its 16 before it, so their properties are proved at those sizes
by no run.

3.5 Mutants
~~~~~~~~~~~

``make mutants`` plants 31 one-line faults in the RTL, each in its own copy of
the tracked files under ``$(BUILD)/mutants``, and runs the test named for it.
These are deliberate test bugs and never enter the product. A mutant is killed
when its test fails (a bench check, an assertion, the scoreboard or a cycle
watchdog). A build error, a fault that cannot be applied and a run past the
wall-clock limit of one hour are errors, never kills. Each test first runs
once without a fault and must pass. The run fails on a survivor that is
neither proved equivalent by an eqy proof (``dv/mutants/eqy/<id>.eqy``) nor
waived, on an error and on a failing baseline, and at most two mutants may be
waived, each with its reason in the table. A mutant marked proved that its
test kills also fails the run, because the kill contradicts the proof.
``run.py`` checks its verdict rules against a table of every test result and
status before each run.

An eqy proof reads the unchanged snapshot and the mutant copy of the run, named
in its config as ``${EU_SOURCE_TREE}`` and ``${EU_MUTANT_TREE}``, and is run
only when the mutant survives its test.

The lines were drawn once by ``dv/mutants/draw.py`` with ``shuf`` on the RTL
of commit 802e9e7, and are never drawn again. The units are the RTL folders
of ``eu_ingress``, ``eu_precheck``, ``eu_out``, ``eu_enc``, ``eu_bf``,
``eu_seq``, ``eu_rec``, ``eu_regs``, ``eu_llr``, ``eu_ms``, ``eu_xor``,
``eu_patrol`` and the library (``rtl/lib``). Checkers, packages, the
generated edge table, the macro simulation models and the top-level wiring
are left out. A candidate line is an assign, a procedural assignment, an if
or a ternary, other than a reset branch header. Every candidate of
``eu_seq``, ``eu_rec``, ``eu_regs`` and ``eu_patrol`` is control logic, and
in the other units a candidate is control logic when it names a handshake,
state, count, pointer, ownership or timing signal. The 30 lines were shared
among the units by their candidate counts, and the 15 control lines were
filled first from the control units and then from the datapath units by
their control candidates. The shares are ``eu_ingress`` 3, ``eu_out`` 3,
``eu_enc`` 1, ``eu_bf`` 3, ``eu_seq`` 4, ``eu_rec`` 3, ``eu_regs`` 3,
``eu_llr`` 1, ``eu_ms`` 3, ``eu_xor`` 2, ``eu_patrol`` 1 and the library 3.
``eu_precheck`` has 68 of the 3,827 candidates, which gives it a share of
none, so no unit's share is still to come.

The fault on a drawn line is the first of the following rules that applies,
leftmost first. Operators and literals of widths, part-select bounds and
parameters are never changed. A drawn line without an operand (the opening
line of a multi-line assignment pattern) takes its fault on the next line of
the same statement.

1. Swap a comparison (``==`` and ``!=``, ``<`` and ``<=``, ``>`` and ``>=``).
2. Swap a logical, bitwise or arithmetic operator (``&&`` and ``||``, ``&``
   and ``|``, ``+`` and ``-``).
3. Negate an if condition or a ternary select that is a single signal.
4. Change a literal or a literal element index (0 and 1, ``'0`` and ``'1``,
   an enumeration name to the next).
5. Tie the right-hand side to zero.

When a drawn line is rewritten or moved, its row of the mutant table follows
the new line with the same fault. m03 now ties the bank taken from the head
of the bulk request slice, m09 ties the ok field at the header input of the
shared result stage of eu_bf, m12 and m13 name ``eu_seq_arb``, to which the
sweep and verdict logic moved, and m28 names ``eu_bulk_core``, to which the
bulk request mux moved.

Row f01 is not a drawn line. It was found outside the draw, passing every
test of ``make test`` at the time, and is kept in the table so that every
CI run shows it killed. It negates the condition under which ``eu_bf_core``
samples the decoder configuration at the start of a decode, so that the
sampled limits, bounds and thresholds follow ``cfg`` in every cycle but the
start. It is killed by the configuration case of ``bf_array`` (section 3.1),
which ``make mutants`` runs. The same fault is also killed by
other tests, each run outside CI with ``make mutants MUTANT_FLAGS="--only
f01 --test <test>"``. The runs of the following table were made on commit
f1b94b0, except the two top-level tests on the RTL models, which ran on
commit 2997fd0 with the same RTL and the same test. Each baseline passed.

=================================== ============ ==================== ==========
Test                                Run of f01   Checks failed        Verdict
=================================== ============ ==================== ==========
``bf_array``                        41 s         259 of 81,357        killed
``bf_array_single``                 39 s         55 of 126,215        killed
``top_large_bf_config_start``       112 s        10 of 1,065          killed
``top_small_bf_config_start``       85 s         10 of 1,017          killed
``top_large_macro_bf_config_start`` 102 s        10 of 1,065          killed
``top_small_macro_bf_config_start`` 71 s         10 of 1,017          killed
=================================== ============ ==================== ==========

In every phase of the bench case the results of the decodes started before
the change differ from the model, and those dispatched after it match. In
``bf_config_start`` the jobs of the threshold and weight bound phases are
corrected at their hard read instead of ending clean at Retry 1, and in the
stall and iteration limit phases Retry 1 is offered 346 and 1,582 cycles
after the hard plane instead of 2,920 or more.

In the fresh-clone CI run of commit 7055fb7 (``bash .ci/run``), 29 mutants
were killed (f01 among them, by ``bf_array`` in 87 s), m04 survived its test
and was proved equivalent, m12 is waived with the reason of the table, and
none survived otherwise. Five mutants
survived the benches as they stood when the table was drawn. m01, m14 and m26
are now killed by new cases of ``ingress_smoke``, ``seq_kinds`` and
``xor_unit``. m04 was first waived after the cases written for it gave the
same outputs with and without the fault, and m12 is waived because no test
drawn from the specification can fail on it.

m04 is proved equivalent by ``dv/mutants/eqy/m04.eqy`` and marked proved,
so m12 is the only waiver. The proof compares ``eu_out_dec``
with and without the fault inside a wrapper (``m04_env.sv``) that feeds it a
well-formed result stream, in which a header opens every result and a failure
header is its own last beat, and that shows each output field only while its
valid is high, as ``eu_out`` reads them. The registers the fault cannot reach
are matched, and one partition holding every output keeps the stream state,
the header and the check and corrected bits of the current and finishing
results, which ``abc pdr`` proves equal under x-propagation from an unknown
start. Every partition is proved, so the proof is complete for that stream.
A control run with the corrected count taken from the header register instead
was found not equivalent in the output partition. The proof does not cover a
stream that breaks the rule, for which the fault is visible. The rule is the
one the ``res_merge`` proof assumes of each decoder and proves of the merged
link that feeds ``eu_out``, and the ``eu_res_merge`` checker asserts it in
simulation.

Each mutant runs against the unit's own bench. The ``eu_rec`` mutants run
against ``rec_unit`` and the ``eu_bulk_core`` mutant against
``llr_smoke``, whose bench contains that module inside ``eu_bulk_share``.

3.6 Gate-Level Checks
~~~~~~~~~~~~~~~~~~~~~

``make gate UNIT=<unit>`` simulates the routed netlist that ``make pnr`` leaves
for the unit. Icarus runs it with the ASAP7 RVT cell models of the flow, whose
UDP flops start unknown, in the bench ``dv/gate/tb_gate_<unit>.sv``. Reset is
held for 8 cycles with unknown inputs in the first four. After reset every
valid, ready, event and status output must be known, with the valids and
events low, and it must stay known through a short directed sequence.

Every unit bench includes ``dv/gate/eu_gate_unit.svh``, which holds the clock,
the reset, the cycle watchdog, the known-value check of every cycle and the
check counts with the final line. The bench itself gives its port list and
netlist instance, the outputs that must be known (``check_known``), their idle
values after reset (``check_idle``), its inputs in the two halves of reset
(``drive_unknown`` and ``drive_reset``) and its directed sequence with its own
checks. The known-value check runs at each rising edge of the idle cycles after
reset and 1 ns after each falling edge of the directed sequence, where the
neighbours have driven their inputs and an engine with an input-to-output path
(eu_ms_write) has settled. A bench prints its known-value checks apart from its
other checks, because their number follows the length of the run.

The eu_bf and eu_ms_unload benches, whose units end in the same result port,
also include ``dv/gate/eu_gate_result.svh``. It holds the result port signals,
the header fields and beat counts kept by job, and the known-value check of
its flags and header fields. Each bench keeps its own watch of the port and
gives the value that every data beat must hold.

A bench of a lane unit is built at the size of its layout (``LAYOUT_Z``). The
benches are listed in the following table with the netlists they have run on.

================ ============================================================== ==========================
Bench            Directed sequence after reset                                  Netlist run, checks passed
================ ============================================================== ==========================
``eu_patrol``    A pass over an empty list, which must end at once with one     Routed, 1,231
                 pass event, PASSES at one and no request, then a pass over
                 three blocks of two pages, two of them on one die, with every
                 few request handshakes refused. The request fields are checked
                 for known values whenever a request is valid
``eu_rec_arb``   Random traffic from both clients and from the server port,     Routed, 2,367
                 where the server must show the oldest request handed over and
                 hold it until taken, and responses must reach the client named
                 by the route bit one cycle later with that bit cleared
``eu_ms_unload`` A failed decode, which sends its header alone, then a success  Routed, 346
                 that sends its header and the 65 systematic beats of the
                 decisions with its corrected count, under result stalls
``eu_xor``       A rebuild for a failed die outside its group, which ends at    Routed, 503
                 once with no member read, then a rebuild aborted by a failed
                 member
``eu_regs``      Identity and reset reads, a write read back, an unmapped       Synthesis, 408
                 access, and a firmware record read whose end raises the
                 enabled interrupt
``eu_precheck``  An erased plane, then two random planes back to back (Z = 64)  Routed, 323
``eu_llr``       One dispatch, its three planes read and streamed as 73 LLR     Routed, 1,534
                 beats, each lane checked against the table (Z = 128)
``eu_out``       A status completion, then a clean bypass of 65 beats checked   Synthesis, 872
                 against the slot (Z = 64)
``eu_bf``        The zero codeword, then the same with one bit flipped, which   Synthesis, 969
                 is corrected in one iteration (Z = 32)
``eu_rec``       A lookup that misses and fetches its record from DRAM, the     Synthesis, 2,346
                 same lookup as a hit, and a firmware read of another block
``eu_enc``       A codeword of the host format under output stalls, then one    Synthesis, 583
                 that ends early with its length error (Z = 64)
``eu_ingress``   The credits of every pool after reset, a hard plane to the     Synthesis, 1,612
                 precheck stream and back over the clean port, and a plane with
                 a read error (Z = 64)
``eu_seq``       One host read of the small build (64 jobs) from its request    Synthesis, 646
                 through the lookup, the descriptor with its context and the
                 clean verdict to the bypass notice of eu_out
``eu_ms_syn``    The zero codeword, which passes its zero test, a stream of     Synthesis, 403
                 posterior updates over several rows, the same stream again,
                 which cancels it, and a codeword with one bit set, which
                 fails (Z = 64)
``eu_ms_write``  A decode of two iterations and one of one iteration, each      Synthesis, 23,227
                 ended by an abort, with layers handed over as the read engine
                 does. Every message sign is written once an iteration, and no
                 write of the next iteration starts before its release (Z = 64)
``eu_ms_read``   A decode to its limit of two iterations against a write        Synthesis, 9,573
                 engine model with tagged writes, in which every schedule entry
                 is read once an iteration, then a decode stopped after its
                 first iteration, after which every enable stays low (Z = 16)
================ ============================================================== ==========================

The benches marked synthesis have run only on the netlist of ``make synth
UNIT=<unit>`` at their size (``make gate-x`` with ``GATE_NETLIST`` naming that
netlist), because their units have no routed netlist yet, and ``make gate``
has not run them. The eu_ms_write netlist was made with
``SYNTH_MEMORY_MAX_BITS=8704`` (functional specification, section 13.5). The
eu_seq netlist was made with ``EU_PARAMS='NUM_ACC 1 NUM_DIES 32 NUM_JOBS 64'``,
the parameters of its layout. Its port widths come from the package and not
from these parameters, so the same bench takes the netlist of either build.
The eu_xor, eu_precheck and eu_llr benches ran on the routed netlists of
their layouts (``make gate-x UNIT=eu_xor``, ``make gate-x UNIT=eu_precheck
LAYOUT_Z=64`` and ``make gate-x UNIT=eu_llr LAYOUT_Z=128`` with
``GATE_NETLIST`` naming the routed netlist of the layout run) with the same
counts as on their synthesis netlists. The first run of the eu_seq bench
found the per-die credit counts unknown after reset, which was fixed in the
RTL (functional specification, section 13.2). A deliberately faulty copy of
the eu_xor bench, in which the ``rebuild.ended`` input stays unknown after
reset, failed 2,090 checks. Copies of the eu_ms_syn, eu_ms_write and
eu_ms_read synthesis netlists in which the ``check_valid``, ``msg_re`` or
``token`` output was made unknown failed 393, 24,254 and 12,092 checks, so
the known-value check can fail.

After the benches took the shared include, every bench was run again on the
synthesis netlist of its unit, and so was its earlier form on the same
netlist. Each netlist was made by ``make synth UNIT=<unit>`` at the size and
with the settings given above, and each bench ran as ``make gate-x`` with
``GATE_NETLIST`` naming
``build/syn/<unit>[_z<z>]/results/asap7/<unit>/base/1_2_yosys.v``. The
following table gives the checks passed, and none failed.

================ ====== ====== ============ ============ ======= ==============
Bench            Z      Cells  Known-value  Other        Total   Earlier bench
================ ====== ====== ============ ============ ======= ==============
``eu_rec_arb``   whole  1,889  414          1,953        2,367   2,366
``eu_patrol``    whole  10,995 1,088        143          1,231   1,231
``eu_ms_unload`` 256    15,635 317          29           346     346
``eu_xor``       whole  34,759 431          72           503     503
``eu_precheck``  64     34,628 293          30           323     323
``eu_llr``       128    39,678 560          974          1,534   1,534
``eu_regs``      whole  43,353 309          99           408     408
``eu_rec``       whole  51,717 2,309        37           2,346   2,346
``eu_out``       64     40,536 562          310          872     872
``eu_enc``       64     49,408 390          193          583     583
``eu_bf``        32     42,971 649          320          969     969
``eu_ms_syn``    64     40,045 377          26           403     403
``eu_ms_write``  64     45,868 23,197       30           23,227  23,227
``eu_ms_read``   16     52,295 9,544        29           9,573   9,573
``eu_seq``       whole  46,192 594          52           646     646
``eu_ingress``   64     51,058 1,245        447          1,692   1,612
================ ====== ====== ============ ============ ======= ==============

Every total of an earlier bench equals the figure of the first table where it
gives one, on the routed netlist as on the synthesis one, because the cell
models run without delays and no check depends on placement or buffering. The present
eu_rec_arb bench counts one check more, because its known-value check moved
from the rising edge of its traffic watch to the falling edge of the include,
and the falling edges with the watch on outnumber its rising edges by one.
The eu_ingress bench has 80 checks more, because it now checks its outputs in
the 20 idle cycles after the slot credits (three known-value checks and one
idle check a cycle), which it waited through unchecked before. The eu_patrol
routed run of the first table gave no count.

The eu_bf and eu_ms_unload benches were run again after they took the result
include, each with its earlier form beside it, on fresh netlists of ``make
synth UNIT=eu_bf LAYOUT_Z=32`` (42,971 cells) and ``make synth
UNIT=eu_ms_unload`` (15,635 cells). Both forms passed 969 checks on eu_bf
(649 known-value) and 346 on eu_ms_unload (317 known-value), with none
failed. Copies of these netlists with one bit of ``res_data`` inverted failed
1 check on each bench, and a copy of the eu_ms_unload netlist whose
``res_hdr`` is unknown whenever it is set failed 7.

For eu_patrol ``make gate`` also runs the unit bench ``tb_patrol`` (large
parameters, seed 1) against the routed netlist in Verilator. A shell with the
unit's own ports (``dv/gate/eu_patrol_shell.sv``) holds the netlist, whose top
is renamed, and ``dv/gate/asap7_dff.v`` models the flops, because Verilator
takes no UDP table. Every flop starts from a seeded random value in this run,
so it covers long sequences but cannot show an unknown value.

The checks above are unit-level checks, and section 3.6.1 gives the build
top on synthesized netlists. No timing is simulated (the cell models are run
without delays).

3.6.1 Build Top on Unit Netlists
''''''''''''''''''''''''''''''''

``make gate UNIT=eu_top_small`` runs the small build assembled from the unit
netlists of ``make synth UNIT=eu_top_small`` and its glue netlist, which are
synthesis netlists before placement, in Icarus on the replay bench
``dv/gate/tb_gate_replay.sv`` (section 3.6.2). ``GATE_SYN`` names the folder
of the synthesis run (``build/syn`` by default) and ``REPLAY_CASE`` the case
file, which ``make replay-case`` writes from a ``gate_ladder`` run of the
class testbench at RTL in the same tree. ``dv/gate/top_gate.py`` reads the
plan of the synthesis run, takes the netlist of every unit instance from the
unit cache, and fails when a netlist or the glue is missing, when a netlist
was made from sources that differ from the tree, or when a cell of a netlist
has no model.

Icarus needs about 11 kB of memory for every cell instance while it compiles,
which puts the 2,318,518 cells of the small build near 26 GB. ``top_gate.py``
therefore writes a copy of each netlist in which every combinational cell of
up to six inputs (68 kinds, 2,098,187 cells) is a user-defined primitive for
each output. Its table is the PDK cell model evaluated on every 0, 1 and X
input, so the primitive and the model agree on every input. A generated bench
drives every primitive beside its cell model with every 0, 1, X and Z input
and must pass before the netlist is compiled. Flops, tie cells and macros stay
instances of their models.

Each run has a build target and a run target. The build runs under a virtual
memory limit (``GATE_ICARUS_MEMORY``, 16,000,000 kB) and every step under a
time limit (3 h). A target fails on a build or run that stops, on a time-out,
and on a log without a line ``N passed, 0 failed``. The following table gives
the two runs.

===================== =================================================================
Target                Run
===================== =================================================================
``gate-top-data``     ``dv/gate/asap7_dff.v`` for the flops and the macro models of
                      ``rtl/lib/asap7``, every flop and macro word, and the read data
                      of a macro in a cycle without a read, drawn from ``GATE_SEED``.
                      The bench drives the case file's stimulus, answers every
                      descriptor by its key and every AXI request from its memory
                      model, and compares every host beat and completion with the
                      model's expectation
``gate-top-x``        The PDK flop models, whose UDP state starts unknown, and the
                      macro models, whose words start unknown. The bench replays the
                      register setup and the first job (``REPLAY_X_JOBS``, 1) and
                      fails on the first X or Z, from the first cycle after reset, in
                      a valid, ready or last flag of every stream, the descriptor,
                      credit and AXI channel valids and readies, PREADY, PSLVERR and
                      the interrupt
===================== =================================================================

In the Icarus data run each flop of ``asap7_dff.v`` waits on a ``buf`` copy
of its clock, because Icarus compares every edge event with every other one on
the same net while it compiles, which took 269 s for 40,000 flops on one clock
and does not end in useful time for 219,824. ``GATE_IDLE=1`` gives the X run
the idle steps of the replay bench in place of a case file (section 3.6.2).
This is the default for ``UNIT=eu_top_large``, whose ``make gate`` runs only
the X build and run, because the class testbench writes no case file of the
large build. The X image serves both forms, and the idle run writes
``idle.log`` beside ``run.log``. The bench takes the ports of the build top,
the control output vector and the idle inputs from
``dv/gate/eu_gate_ports.svh``.

``GATE_UNITS=eu_ms,eu_bf`` (a comma list) runs the class testbench ``eu_tb``
in Verilator on the RTL top with those units at gate level and the rest at
RTL (``gate-top-2s``). Each listed unit gets a generated shell with the RTL
module's name, parameters and interface ports around its renamed netlist,
and the shell fails elaboration when the parameters differ from those of the
synthesized instance. A unit that holds another as a black box (``eu_bf``
inside ``eu_bf_array``) takes that netlist too. Netlist C++ is compiled at
``-O0`` (``GATE_CFLAGS``). A Verilator build with the eu_bf netlist (350,297
cells) was still elaborating after 32 minutes, so this form serves small
units only.

The bound checkers of ``rtl/eu_checkers.f`` bind to RTL modules and cannot
reach inside a netlist, so the whole-netlist runs have none of them. The
scoreboard's expectations reach the replay through the case file.

The runs of the following table were made on the shared 8-core build machine
with other jobs beside them and with the present replay bench, both on the
netlists of ``make synth UNIT=eu_top_small`` of the RTL of commit 6a1ac86
and the case file that ``gate_ladder`` writes on that tree. The build figures are
those of ``make gate-top-x-build`` and ``make gate-top-data-build``, and the
simulation figures those of ``make gate-top-x`` and ``make gate-top-data``.
Wall time and peak memory are those of ``/usr/bin/time -v``.

============================== ============== ============== ===============================
Run                            Build          Simulation     Result
============================== ============== ============== ===============================
``make gate-top-x``            5 min 12 s,    9 min 21 s,    2,740 passed, 0 failed,
                               8.49 GB        2.53 GB        390 cycles, 1 job
``make gate-top-data``         3 min 52 s,    1 h 59 min,    17,765 passed, 0 failed,
                               8.12 GB        3.43 GB        3,932 cycles, 3 jobs
============================== ============== ============== ===============================

The X run compared every expectation that it replayed, with the same counts
a kind as the X run of the same case file on the RTL (section 3.6.2): 65 host
beats, one completion status, one descriptor, 24 APB read values, 31 PSLVERR
values and four credits home, with 1,550 per-cycle checks. The data run
compared every expectation of the ``gate_ladder`` case file (195 host beats,
three completion statuses, four descriptors, 31 APB read values, 38 PSLVERR
values, one poll and four credits home) and made 17,765 checks in 3,932
cycles, exactly the counts of the same case file on the RTL (section 3.6.2).
Its simulation ran beside a detailed route and the X run.

An earlier version of the bench set its run flag on the falling edge that
releases reset, and the read-data, host and record-memory neighbours woke on
that same edge. Whether they saw the flag in that cycle depended on the order
of the processes. Verilator ran them from that cycle and Icarus from the
next, so the two LFSRs of the TVALID gaps and the host backpressure ran one
step apart, and the RTL run counted 17,754 checks in 3,930 cycles (2,736 in
390 cycles in the X run). The neighbours are now started at the following
rising edge, which is the cycle in which Icarus started them before. An X
run over all three jobs, with the earlier bench, had no failure up to about
3,597 cycles when it was stopped, so it has no result.

The first X run, on the netlists before the host last flag was gated, failed
at the first cycle after reset on ``host_tlast``, which was the unreset data
register of the output slice of eu_out. An earlier unit run from X found the
die credit counts of eu_seq unknown after reset. Both were fixed in the RTL.

The runs simulate no delay, so they show neither timing nor glitches, and
they use synthesis netlists, not the routed ones of section 3.6. A run from
random values cannot show an unknown, and the X run covers the register setup
and the clean codeword only. The large build has not been run at gate level.

3.6.2 Replay Bench
''''''''''''''''''

The assembled netlist cannot run the class testbench in Icarus, which takes no
classes, so ``dv/gate/tb_gate_replay.sv`` drives the flat ports of
``eu_top_small`` from a case file written by a run of the class testbench at
RTL. ``make replay-case`` runs ``gate_ladder`` (seed 1) with
``+CASE=build/replay/gate_ladder.case``. The test then records the stimulus
of the run and the expected results, and writes the file at its end, only
when every check of the run passed. The expected values come from the
scoreboard's model and the die model, never from the design's outputs.
Without the plusarg the test and its checks are unchanged.

A descriptor is answered by the read entry with its die, block, page,
codeword and read offset, taken in the order of that key's occurrences, so a
codeword read twice at one offset gets the planes of each read in turn. The
sensings, soft delta, pool and patrol fields of the entry are those the
scoreboard predicts for the read. The file is plain text with one record a
line and hexadecimal addresses, data and beats, as the following table
shows.

=============== =================================================================
Line            Fields
=============== =================================================================
``case``        Test name and build
``watchdog``    Cycle limit of the replay (the test's watchdog)
``pools``       Slots of the normal, soft and rebuild pools
``die_credits`` Die credits of a die (DIE_CREDITS)
``mem``         Word address (byte address / 16) and 128-bit contents of a
                record-table word that the DRAM model held at the first request
``read``        Die, block, page, codeword, offset (two's complement),
                occurrence, sensings, soft delta, pool, patrol and plane count,
                followed for each plane by a ``plane`` line
``plane``       Plane and beat count, followed by one line a beat with the
                read-error flag and the 512-bit beat
``completion``  Tag, beat count, outcome, path, retries, iterations, corrected
                bits and a mask of the known counts (1 iterations, 2 corrected
                bits), followed by one line a beat
``wait``        The steps after it wait until this many completions arrived
``apb_write``   Address, data, PSTRB, PPROT and expected PSLVERR
``apb_read``    Address, expected data, compare mask, PPROT and expected PSLVERR
``apb_poll``    Address, expected data, mask, PPROT and a cycle limit. The read
                is repeated until the masked data match
``request``     Tag, die, block, page, codeword, page type, stripe enable,
                stripe group and deadline
``end``         Last line
=============== =================================================================

The bench is a plain module with tasks, so Icarus 13 compiles it with
``-g2012``. It reads the whole file, holds reset for 8 cycles with every
input known, and then takes the steps in order. Every neighbour drives at the
falling edge and samples the outputs 1 ns later, which is 0.25 ns before the
rising edge. The control outputs are checked from the falling edge that
releases reset. The read-data, host and record-memory neighbours start at the
rising edge after it, and the idle state at the end of the run is sampled at
a rising edge, where no neighbour writes. The bench draws no random numbers,
so a case file gives the same cycles and checks in Icarus and in Verilator
wherever the design is cycle-exact. Only a failing run can count a few checks
more in one simulator, because the processes that check in the cycle of the
first failure run in each simulator's own order. Icarus 13 cannot elaborate
the RTL of the small build (unpacked array parameters of the packages and
the RAM wrappers, and syntax of several units), so the replay runs on the RTL
in Verilator only. The neighbours of the following table are set up.

============== ==================================================================
Port group     Behaviour and checks
============== ==================================================================
APB            One access every three cycles. PREADY must be high in the access
               phase, and PSLVERR and the masked read data must equal the file
Requests       Driven in file order and held until ``req_ready``
Descriptors    ``desc_ready`` is always high. A descriptor must have a read
               entry with the expected fields, and its die must hold a credit
Read data      The planes of a read follow 24 cycles after its descriptor,
               after one slot credit of its pool, back to back, with TVALID low
               in about one cycle of four (a 16-bit LFSR from 0xACE1). A die
               credit is returned after the last plane, one a cycle
Host data      TREADY is low in about one cycle of four (an LFSR from 0x5A5A).
               Every beat is compared with the model by TID, ``host_tuser``
               must be zero before TLAST and the status fields must match on
               TLAST, at most two completions may be open, and a beat must be
               held until TREADY
Record memory  Address and write channels always ready, single 16-byte INCR
               bursts, OKAY responses in order 20 cycles after the request,
               from a memory loaded with the ``mem`` lines
Encoder        Idle
============== ==================================================================

The bench stops at the first failed check, which includes an X or Z on any
control output (PREADY, PSLVERR, irq, ``req_ready``, ``desc_valid``,
``slot_credit``, ``rd_tready``, ``host_tvalid``, ``host_tlast``, the AXI
valids and readies and ``wlast``, ``enc_in_tready``, ``enc_out_tvalid`` and
``enc_out_tlast``) in any cycle after reset, a descriptor without an entry,
a missing completion and the cycle watchdog. At the end every issued job must
have completed and every slot credit, die credit and record transaction must
be home. ``+XCHECK`` (or the define ``EU_XCHECK``) is the mode of the run from
the PDK's flops, which start unknown. In it a host or register data bit that
is X is counted and reported, and only the known bits are compared.
``+JOBS=<n>`` stops the steps before request n + 1, so the X run takes the
register setup and the clean codeword. Icarus 13 returns 1 from
``$isunknown`` of a concatenation even when every bit is known, so the bench
finds unknown bits by a reduction XOR.

Every check of the bench belongs to one of three groups. An expectation
compares an output with a value that the case file gives, and it is counted by
its kind. A protocol check covers a handshake, a register access, the form of
the case file or the end of the run, and its number follows from the case file
and the transfers of the design. A per-cycle check runs in every cycle or every
cycle of a wait: the control outputs known, the pool credits within their
slots, a host beat held until TREADY, the cycle watchdog and the repeated
accesses of a poll. The RTL run and a netlist run of one case file can thus
differ only in their per-cycle checks. The bench counts the expectations of
each kind while it reads the case file, and the kinds are given in the
following table.

================= ================================== ===================================
Kind              Given by                           Compared
================= ================================== ===================================
host beats        A beat line of a ``completion``    Each host beat taken, by TID and
                                                     position
completion status ``completion``                     The status fields on TLAST
descriptors       ``read``                           Sensings, soft delta, pool and
                                                     patrol of the descriptor that takes
                                                     the entry
APB read data     ``apb_read``                       PRDATA under the mask
APB PSLVERR       ``apb_read`` and ``apb_write``     PSLVERR of the access
APB polls         ``apb_poll``                       The masked data reached within the
                                                     cycle limit
credits home      ``pools`` (one a pool) and         The slot credits of each pool and
                  ``die_credits``                    the die credits at the end
================= ================================== ===================================

The ``mem`` lines hold the record table that the DRAM model held at the first
request, which is stimulus of the record reads, and the case file gives no
expected memory contents, so the record transfers have protocol checks only.
Under ``+JOBS`` the steps taken stop before the first request past the limit,
and a read entry is replayed with the request of its codeword. A member or
patrol read belongs to no request and is replayed only without a limit. At the
end the compares of each kind must equal its expectations in the steps taken.
A kind with fewer or more compares fails the run with the kind named, as in
``FAIL cycle 3927: host beats: 194 compared of the 195 replayed``, and a
mismatch of any compare still stops the run at once. Before its final count
line the bench prints the counts of every kind and group, as in the following
data run of ``make replay-rtl``.

::

  expectation             given  replayed  compared
  host beats                195       195       195
  completion status           3         3         3
  descriptors                 4         4         4
  APB read data              31        31        31
  APB PSLVERR                38        38        38
  APB polls                   1         1         1
  credits home                4         4         4
  checks: 276 of expectations, 1733 of protocol, 15733 per cycle
  17742 passed, 0 failed

``+IDLE`` replaces the case file with nine register accesses and the pool
sizes of the build. The accesses read the identity and BUILD_JOBS, write and
read back IRQ_ENABLE (0xFFF) and RETRY_COUNT (3), read JOBS, and write and read
an unmapped address, which must answer with PSLVERR. The run lasts at least 120
cycles after reset, and at the end the interrupt must be low with every event
enabled. This form takes either build (``EU_SMALL`` selects the small top) and
needs no case file. It replaces the idle bench that stood beside the replay
bench, whose accesses and end checks it takes over.

``make replay-rtl`` builds the bench on the RTL of the small build with the
bound checkers in Verilator and runs the data, X and idle forms. ``make
replay-rtl-corrupt`` runs the deliberate tests of the expectations, each a copy
of the case file with one change that the bench must stop on. ``make
replay-rtl-dropped`` builds a copy of the bench in ``build/replay/dropped`` in
which the compare of beat 9 of the first completion is left out, and the run
of that copy on the case file must fail on the count of host beats. It
verilates the whole RTL, as ``make replay-rtl`` does. The results are given in
the following table.

================================== ==================================================
Run                                Result
================================== ==================================================
``make replay-case``               408 passed, 0 failed. 43 steps, 4 reads with 6
                                   planes, 3 jobs
``make replay-rtl``, data run      17,765 passed, 0 failed in 3,932 cycles. 276
                                   expectations, 1,733 protocol and 15,756
                                   per-cycle checks
``make replay-rtl``, X run         2,740 passed, 0 failed in 390 cycles (1 job). 126
                                   expectations, 1,064 protocol and 1,550
                                   per-cycle checks
``make replay-rtl``, idle run      519 passed, 0 failed in 129 cycles. 19
                                   expectations, 19 protocol and 481 per-cycle
                                   checks
``make replay-rtl-dropped``        Fails at the end of the run on ``host beats: 194
                                   compared of the 195 replayed`` (17,734 passed, 1
                                   failed)
``make replay-rtl-corrupt``, beat  Stops at beat 9 of the clean completion
``make replay-rtl-corrupt``,       Stops at the min-sum completion's status
status
``make replay-rtl-corrupt``, read  Stops at the soft read's descriptor
================================== ==================================================

The rows of ``make replay-case`` and ``make replay-rtl`` were made on the tree
of commit 6a1ac86 and the deliberate runs on an earlier case file of the same
test. The X run replays the register setup and the first job: 65 host beats, one
status, one descriptor, 24 register reads with their PSLVERR, 7 writes and the
4 credit checks.

4 Cover Points
--------------

The cover points of the test plan are listed in the following table with the
test that reaches each and the SVA cover properties of the bound checkers
that count it. ``dv/coverage/cover_points.txt`` lists the labels that ``make
coverage`` requires, each with its cover property. The points whose row names
no property are checked by their tests only and are not in that list.

.. list-table::
   :header-rows: 1
   :widths: 40 22 38

   * - Cover point
     - Test
     - Cover properties
   * - Clean bypass with the host ready and with backpressure
     - smoke, random_s1
     - ``c_bypass_fire``, ``c_host_stall``
   * - Clean reader and bulk reader competing for a bank
     - bypass_latency
     - ``c_clean_bulk_compete``
   * - Bank write queue full (TREADY low)
     - bypass_latency
     - ``c_queue_full``
   * - Decode succeeding at 0, 1 and several iterations
     - decode, bf_array
     - ``c_decode_iter0``, ``c_decode_iter1``, ``c_decode_iter_many``
   * - Decode stopped by the iteration limit and by the stall rule
     - bf_array
     - ``c_decode_limit``, ``c_decode_stall``
   * - Decode failing
     - bf_array
     - ``c_decode_fail``
   * - Guard failure after decoder success
     - zero_syndrome
     - ``c_guard_fail``
   * - Retry at each table entry
     - retry
     - ``c_retry_each_entry`` (the retry that reaches the last entry not yet seen), ``c_retry`` (every retry)
   * - Uncorrectable after the last retry
     - retry
     - ``c_uncorrectable`` (any rung)
   * - Deadline in die queue, FIFO, decoder, record miss, planes
     - deadline
     - ``c_deadline_queue``, ``c_deadline_decode`` (decoder and its FIFO), ``c_deadline_lookup``, ``c_deadline_planes``
   * - Gate claim lost by a late result
     - deadline, note_lost
     - ``c_claim_lost``, ``c_note_lost``
   * - Record hit, miss, merge into a miss, write-back wait
     - record_race
     - ``c_rec_hit``, ``c_rec_fill``, ``c_rec_merge``
   * - Miss behind a write-back whose B response is held
     - record_wb_wait
     - ``c_rec_wb_wait`` (lookup merged into an MSHR waiting for its B response)
   * - Record write-back error response
     - record_wb_error
     - ``c_rec_wb_error``
   * - DRAM error response
     - dram_error
     - ``c_rec_fetch_error``
   * - Every protocol error kind
     - protocol
     - ``c_read_fail``, ``c_drained``, ``c_beat_error``
   * - Reset with jobs in every rung
     - reset_every_rung
     - ``c_reset_rungs`` (Hard, Retry, Soft and Rebuild)
   * - Host read offered during a patrol sensing of its die
     - patrol_preempt
     - ``c_patrol_preempt`` (patrol read of the die taken by the channel, its hard plane not yet checked)
   * - Read with sensings held while the soft slots spoken for leave no room
     - soft_room
     - ``c_read_held`` (head of the held queue live with every soft slot spoken for)
   * - Soft rung read held for the spare soft slot, and a first read with sensings giving up its min-sum decode
     - seq_kinds
     - ``c_read_spare`` (head of the held queue a Soft rung read with one slot free and an uncounted read out), ``c_give_up``
   * - Read with sensings at its die after its job ended
     - seq_kinds
     - ``c_ended_sensed`` (descriptor with sensings offered and its hard plane not yet in for an ended job)
   * - Patrol pages marked by decode, erased and failed reads
     - patrol_count
     - ``c_patrol_errors``
   * - Listed block skipped for its detected flag
     - patrol_skip
     - ``c_patrol_skip``
   * - Patrol list longer than the cursors
     - deadline_bound
     - ``c_patrol_long_list`` (an entry taken after as many entries as cursors)
   * - Rebuild with K (odd stripe) and without (even stripe)
     - rebuild_odd, rebuild_even
     - ``c_rebuild_k``, ``c_rebuild_no_k``, ``c_rebuild_streamed`` (both together)
   * - Rebuild of the parity member
     - rebuild_odd
     - ``c_rebuild_parity``
   * - Rebuild ended by a failed member and by erased members
     - rebuild_second_fail, rebuild_erased1
     - ``c_member_failed``, ``c_rebuild_failed``, ``c_rebuild_abort``
   * - Parent deadline with members in flight, accumulator reuse
     - rebuild_deadline_reuse
     - ``c_acc_reuse`` (abort of the owner with members in flight)
   * - Reset mid-rebuild
     - rebuild_reset
     - ``c_reset_rebuild``
   * - Member read with sensings, block over the threshold
     - rebuild_member_sensings
     - None
   * - Member released by min-sum
     - rebuild_member_ms
     - None
   * - Stripe-group write during a rebuild
     - rebuild_group_write
     - None
   * - PATROL_CTRL.STOP in the middle of a pass
     - patrol_stop
     - None
   * - Patrol job ended Lost, its plane drained late
     - patrol_lost
     - None

5 Known Issues
--------------

The known issues and features not yet built are listed in the following
table. A failing test listed here runs in CI and is reported without
failing the run (``KNOWN_FAIL`` of the Makefile), and no test is listed so
today.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Uncorrectable completions in ``backpressure``
     - The test requires a heavy job to complete uncorrectable or to end by
       its deadline, and does not require an uncorrectable completion. A
       heavy job reaches ``eu_ms`` only after three read steps through the
       shared read channel, and its failing decode alone takes 11,154 of the
       24,000 cycles of its deadline. The heavy jobs arrive faster than
       ``eu_ms`` can fail them, and ``eu_ms`` takes the oldest live one
       first, which then has less than a decode left. On seed 1 the small
       build (``make test-top_small_backpressure``) gives 312 clean, 55
       corrected, 0 uncorrectable and 33 deadline completions, and the large
       build (``make test-top_large_backpressure``) 625 clean, 119 corrected,
       0 uncorrectable and 56 deadline completions. Every deadline completion
       is that of a heavy job.
   * - Drain of ended jobs behind ``eu_ms``
     - The decode of an ended job stops after the iteration in progress
       (section 7.3 of the functional specification), so ``eu_ms`` holds its
       entry for one more iteration at most. The ``eu_ms`` checker asserts the
       stop within 606 cycles (``MS_CYCLES_1`` of ``eu_code_pkg`` for the first
       iteration and 16 for the zero test), and
       ``ms_unit`` saw the failure header 293 cycles after an end placed in
       the middle of an iteration. ``eu_llr`` does not
       read the ended flags, and a codeword whose job ended while it waited
       in the two-entry dispatch FIFO of ``eu_llr`` is still streamed to
       ``eu_ms`` in 73 cycles before ``eu_ms`` fails it without a decode.
       The idle check of every test allows 750 cycles after the last
       completion for this (section 3.2). In the fresh-clone CI run of commit
       2fbc1de, ``top_small_backpressure`` found the job table empty 654
       cycles after the last completion and ``top_small_deadline_bound`` 5
       cycles, both with seed 1.
   * - Patrol checks at the ports
     - ``eu_seq`` refuses a patrol request for a busy die at the handshake,
       which the ports do not show. The patrol model therefore only requires an idle cycle of the die at
       the channel since its last patrol read, and cannot see a host
       descriptor that waits in the block's own die queue.
   * - Min-sum accuracy
     - The requirement is met at sigma 0.476 and missed at sigma 0.478 on the
       seeds that no screening saw (103 and 104), with the log-sum rule, the
       most-shared layer order, d = 0.3, S = 15, W = 4 and offset 0 (section
       3.3). At sigma 0.476 the min-sum FER is 0.0455 against 0.0240 (ratio
       1.90), and at sigma 0.478 it is 0.1205 against 0.0545 (ratio 2.21),
       against the allowed 2. The row order had missed both points on seeds
       101 and 102 (ratios 3.03 and 2.05), and its pass of 1.81 on seed 1 was
       measured on the codewords that chose the rule and is biased (section
       3.3.1). The floating FER rises steeply between the two points, 0.002
       apart in sigma, so a loss of about 0.001 in sigma (0.02 dB) already
       costs the allowed factor of 2. The check degree of 34 and 35 rules out
       corrections of the two minima alone (section 3.3.2). On the first 400
       codewords of sigma 0.478 of seed 2, 40 iterations instead of 20 bring
       the errors from 55 to 30 against 25 of the floating decoder, so the
       iteration limit of 20 is the main remaining loss (section 3.3.4). The
       floating decoder runs up to 50 flooding iterations. On the screening
       seed neither table 15/3 nor 15/5 closes the gap. By the rule set before
       the layer-order screening, no further screening follows (section
       3.3.3).
   * - Record cache cases 3 to 5
     - ``record_p1_hold``, ``record_p2_hold`` and ``record_port_order`` sweep
       the timing of one operation, but the top level cannot show that a step
       met the exact cycle pair of the model counterexample. Case 3 uses a
       firmware write in place of a set offset, because only the register port
       can be timed to the cycle.
   * - Fixed plans of ``upfront_soft``
     - ``top_*_upfront_soft`` passes on both builds. Its pages follow fixed
       flip plans, and the page that ``eu_ms`` should correct through the
       sharp LLR table (tag 5) was tried on the all-zero codeword, which
       holds only for a table that is odd in the code. With the offset
       min-sum check node the reference model did not correct that page on
       the small build, and the test failed there. The plans are still not
       chosen by the model on the page as written.
   * - Random initial state and macro models
     - Only smoke and random (seeds 1 and 2 on the large build, seed 1 on the
       small build), rebuild_odd, soft and bf_config_start run on the
       macro-model builds from random initial state in ``make test``
       (section 3.2.3). The nine runs passed in the ``make test`` of the
       fresh-clone CI run of commit 7055fb7. Every other top-level case runs
       on these builds only
       in ``make test-macro-all`` outside CI, where all 111 runs of both
       builds passed on commit 826da47, before ``bf_config_start`` was
       written. Each case has run from one set of initial
       values, that of its own test seed.
   * - Timing of the assembled top
     - ``make synth UNIT=eu_top_large`` and ``UNIT=eu_top_small`` time each
       build from out-of-context unit netlists and meet 2500 ps on the RTL of
       commit 6a1ac86 (+57.4 ps and +154.3 ps, no failing endpoint). The run models no placement and no wire, no
       optimization crosses a unit boundary, and the reset is not timed.
       Hold is timed at the fast corner with ideal clocks as the earliest
       change at every unit input against the 25 ps input minimum, which
       assumes that the top clock tree brings the reference sinks of all
       units to one time, and it does not time the slow corner or the links
       between the engines of eu_ms. Both builds meet hold (+0.4 ps each,
       section 13.6 of the functional specification).
   * - Record port slice order
     - The two record port slices of ``eu_rec`` keep the handshake order of
       both ports. A head that has two older operations of the other port
       ahead of it, the first a flush waiting for a running walk, waits for
       the rest of that walk, although its own set may be free. The walk
       case of ``rec_unit`` measures it (section 3.1). A hit handed over just
       after the walk starts waits 527 cycles against 2 cycles alone, with a
       walk of 530 cycles on the large build (143 and 146 cycles on the small
       build). The wait stays within one walk, because the head can only
       arrive once the walk has started, and the design is left as it is. At the
       top level the case does not arise, because only the register block
       issues flushes and it starts the next command only after the flush
       answer, which follows the end of the walk.
   * - Patrol record writes after PATROL_DONE
     - A firmware record write ends only once eu_rec has it (register map,
       section 4.8), but a patrol record write leaves its cursor when
       eu_rec_arb takes it (functional specification, section 10.1.1). A host
       lookup right after PATROL_DONE can therefore reach eu_rec ahead of the
       last writes of the pass and read the records before them. No test
       makes the case.
   * - Rebuild and patrol seeds and builds
     - ``make test`` runs the rebuild and patrol tests on seed 1, and only
       ``rebuild_odd_s2`` and ``patrol_preempt_s2`` repeat a test with seed
       2, on the small build. ``rebuild_member_sensings``,
       ``rebuild_member_ms``, ``rebuild_group_write``, ``patrol_stop`` and
       ``patrol_lost`` run on the small build only there. ``make
       test-seeds`` runs every top-level test on seeds 2 to 5, those five on
       both builds, outside CI (section 2.2). It has run the rebuild, patrol,
       random, backpressure and die-isolation tests on seed 2 at least, four
       of them on all four seeds, and the other 37 tests on seeds 2 to 5
       (section 2.2). In
       ``patrol_stop`` on seed 2 the stop left all four blocks unfinished on
       both builds, so the second pass had no finished block to skip.
   * - Clean Retry 1 read in ``rebuild_odd``
     - ``top_large_rebuild_odd_s5`` and ``top_small_rebuild_odd_s5`` (``make
       test-seeds SWEEP_SEEDS=5 SWEEP_ONLY=rebuild_odd``) fail one check each,
       "member on die 12 clean at Retry 1 from the rebuild pool", at cycle
       27,888 on the large build and 40,681 on the small build. The member on
       die 12 takes a heavy plan and then a clean plan, but a plan without
       flips still reads the page of the die model at the read offset, and on
       seed 5 that page has errors at offset -4. Its Retry 1 read therefore
       takes the bit-flipping path (verdict DECODE) and is corrected. Every
       scoreboard check passes and all three rebuilds are corrected, so the
       design follows the specification and the check of the test assumes a
       clean read that the seed does not give. The test has not been changed.
   * - Accumulator order in ``rebuild_deadline_reuse``
     - ``top_large_rebuild_deadline_reuse_s4`` (``make
       seed-top_large_rebuild_deadline_reuse_s4``) failed 5 checks in the
       sweep, and the test passed on the other seeds and builds of the
       sweep. The test requested a parent on die 50 and then two on die 40
       (tags 2 and 3), and expected the die-50 parent and tag 2 to hold the
       two accumulators while tag 3 waited. Accumulators go to rebuild
       requests in the order they reach ``eu_xor`` (functional
       specification, section 10.2), and a Soft-rung job is queued for
       ``eu_ms`` only once ``eu_bf`` has failed its hard plane (section
       3.2.1), which depends on the data drawn from the seed. On seed 4 the
       Soft-rung planes of the die-50 parent were in at cycle 3,444 and
       those of tag 3 at cycle 3,825, but tag 3 reached ``eu_xor`` first and
       its members were offered from cycle 15,668. At cycle 48,659 the test
       found tag 3 with its members read (expected none), and then the four
       members of tag 3 read at cycles 15,668 to 15,680 (expected after the
       release at cycle 50,659). The die-50 parent took an accumulator only
       at cycle 50,872, once tag 2 had ended. The design followed the
       specification. The test now requests each parent only once the one
       before it has a member offered. With that change the large binary
       passed the test on seeds 1 to 5. A change that waited for the die-50
       parent alone had failed on seed 2, where tag 3 reached ``eu_xor``
       ahead of tag 2, so the wait between the die-40 parents also applies
       to the small build, which has run the changed test on seed 1 only
       (``make test`` in the fresh-clone run of commit 6fdf05f).
   * - Rebuild guard failure at the top level
     - No top-level test makes a rebuilt codeword fail the guard. Every
       member has passed a CRC check (its clean verdict or the guard) before
       it enters the accumulator, and the XOR of such members with the K
       rule passes both CRCs whatever the members hold (section 2.3.1 of the
       functional specification), so no stimulus at the ports reaches the
       event. ``out_smoke`` and the register benches check the REBUILD_GUARD
       bit and STAT_REBUILD_GUARD of a failing rebuilt codeword at unit
       level. ``rebuild_guard`` checks at the top level that both stay clear
       and that the decoded guard failures of members raise MISCORRECTION
       alone.
   * - CI time
     - The run of ``bash .ci/run`` in a fresh clone of commit ccbcca9 with
       an empty HOME and CI=true passed in 1,640 s (27 min 20 s) on eight
       cores beside the layout of one unit (load about 16). Its parts took
       86 s (lint), 675 s (elaboration), 209 s (formal), 1,606 s (``make
       test``) and 1,640 s (mutants) of wall time. The CI run of commit
       955f508 took 1,878 s. The run of commit f625937, with no other job
       on the machine, passed in 707 s, of which ``make test`` took 664 s
       and the mutants 707 s, at 5,284 s of CPU. The run of commit 6595890
       passed in 1,246 s beside the detailed route of one unit, with 568 s
       of elaboration, 1,194 s of ``make test`` and 1,246 s of mutants at
       6,244 s of CPU. The run of commit 8953571, with no other job on the
       machine, passed in 1,659 s (27 min 39 s), with 601 s of elaboration,
       1,563 s of ``make test`` and 1,650 s of mutants at 12,282 s of CPU,
       more than twice the CPU time of the run of commit 6595890 for the
       same tests, mutants and proofs. The run of commit 7055fb7, with no
       other job on the machine, passed in 575 s (9 min 35 s), with 202 s of
       elaboration, 548 s of ``make test`` and 575 s of mutants at 4,375 s
       of CPU, for four more top-level runs and one more mutant, and that
       of commit 9691012 in 597 s at 4,508 s of CPU. The cause
       of these differences has not been found. The time therefore depends
       strongly on the machine and its load. A machine with two cores will
       take far longer, and the 120-minute limit of CI has not been tried
       there.
   * - Decode cycle figures of ``eu_bf``
     - The four intervals of section 6.7 of the functional specification
       (17 + t, 12 + t, 3 and 1 cycles) were read off a run of the design
       and then written into the specification, so the decode cycle check
       holds the design to its present timing and does not show that the
       timing was designed so. The pace of a load itself is not checked,
       and a header that waits behind the previous result of its instance
       is checked only against the one-cycle rule after that result.
   * - Settings changed while a unit works
     - No test checks an ``eu_ms`` decode against MS_LIMITS written while
       it runs (``ms_unit`` and ``soft`` change it only with the decoder
       empty, and ``bypass_latency`` changes it while its load jobs are in
       recovery without knowing whether a decode runs), a rebuild against a
       write of its stripe group while it has members still to request
       (``rebuild_group_write`` rewrites group 3 once its other four
       members have been requested), or a patrol pass against a write of
       PATROL_PAGES during the pass. Faults on one line each were planted in
       copies of the RTL of commit 5804bae. ``eu_ms`` loading its offset in
       every cycle but the decode start, and ``eu_ms`` loading its
       iteration limit in every cycle, passed ``ms_unit`` and the small
       build's ``bypass_latency``, ``soft``, ``soft_room``, ``upfront_room``
       and ``gate_ladder``. ``eu_xor`` cutting the members still to request
       by the live group passed ``xor_unit``, ``xor_unit_small`` and the
       small build's ``rebuild_group_write``, ``rebuild_odd``,
       ``rebuild_even``, ``rebuild_member_ms``, ``rebuild_deadline_reuse``,
       ``rebuild_guard`` and ``reset_every_rung``. ``eu_patrol`` ending a
       cursor at the live page count instead of the one sampled when it
       took its entry passed ``patrol_unit``, ``patrol_unit_small`` and the
       small build's ``patrol_count``, ``patrol_preempt``, ``patrol_stop``,
       ``patrol_skip``, ``patrol_threshold``, ``patrol_lost``,
       ``deadline_bound`` and ``reset_every_rung``. The large build was not
       run with them. Faults of the same kind in the table copy of
       ``eu_llr`` and in the REC_WDATA capture of ``eu_regs`` were killed
       by ``llr_smoke`` and by ``regs_large`` and ``regs_small``. These
       faults are not in the mutant table, and no test has been written for
       them.
   * - Prediction time of the scoreboard
     - The scoreboard predicts a read with the settings mirrored when its
       plane is delivered, while ``eu_bf`` and ``eu_ms`` sample theirs when
       a decode starts and ``eu_llr`` its table when a stream starts. A
       write while a read waits for a busy decoder is predicted wrongly
       unless both settings give that read the same result, which a test
       that writes these settings under traffic must allow for.
       ``bf_config_start`` evaluates its running read again before its
       write. The scoreboard does not check how long a decode takes, so a
       decode that fails early with the same outcome is seen only by the
       timing checks of ``bf_config_start``.
   * - Configuration tests of ``eu_bf``
     - ``bf_config_start`` bounds the cycles outside the decode in each
       Retry 1 gap by those of its calibration read plus 64. They were 122
       cycles on both builds and on the large macro-model build at seed 1,
       and the small build passed seeds 2 to 4, all with the channel model
       at its full rate. The configuration case of the eu_bf benches
       requires at least 256 steps left at the change, so a decoder that
       took the new settings later than that would pass it. Old and new
       settings decode side by side on different instances only in its
       phases with a decode on every instance.
   * - Coverage target
     - ``make coverage`` passes its limits over every ``make test`` run of
       the fresh-clone CI run, after the exclusions of section 2.1. The
       README gives the figures (Measured Results).
       ``dv/coverage/known_gaps.txt`` lists no gap. The patrol
       preemption property counts a host descriptor offered while the
       patrol read of its die is at the channel, from its handshake until
       its hard plane is checked. The sensing lies within that span and is
       visible only in the testbench, where ``patrol_preempt`` checks that
       the offer came before the sensing ended.
       The line points of the constant functions in ``eu_ram_1rw_macro`` and
       ``eu_ram_1r1w_macro`` are evaluated at elaboration only and count as
       uncovered. Coverage slowed the ``bf_array_single`` bench by 5 % to
       12 %, and its cost on a top-level test has not been measured apart.
   * - Reset with jobs in every rung
     - ``reset_every_rung`` places its jobs from the ports, and no port shows
       a decoder busy, so the eu_bf and eu_ms decodes at the reset cycle are
       inferred from delivery times, the model's iteration counts and a
       one-decoder-at-a-time bound. ``c_reset_rungs`` confirms the four rungs
       at the reset. The traffic after the reset uses new blocks, so the
       reload of records written back before a reset is run by
       ``rebuild_reset`` only, and no job after the reset ended
       uncorrectable in the seeds run.
   * - Formal and mutant limits
     - ``make formal`` (section 3.4) proves its properties at reduced sizes.
       ``make formal-full`` (section 3.4.1) proves them again at larger
       sizes outside CI, and the sizes of the small build close there for the
       completion gate with its dropped-claim count and for the sweep
       interval of ``eu_seq``. The gate at the 256 jobs of the large build,
       ``rr_arb`` at 64 dies, the slot pools of both builds and the RAM FIFO
       at 16 and 32 words did not close within 600 s a run, and ``rec_wait`` at its own
       size is bounded at depth 20 only. The ``seq_sweep`` and ``out_dup``
       proofs cut the other sources of their units free. The ``out_dup``
       proof covers the gate of ``eu_out`` together with its dropped-claim
       count, under the rule that the backlog never reaches six, which
       simulation checks only through the checker assertions a break of it
       would fail. Mutant
       m04 is proved equivalent by eqy only for a well-formed result stream
       (a header opens every result), and m12 is waived (section 3.5). Of 18 further one-line
       faults planted outside the table in ``eu_rec``, ``eu_rec_mshr`` and
       ``eu_rec_wait`` while ``rec_unit`` was written, four pass it: the
       default of the lowest free MSHR index, the OR of the waiter valid
       bits, the ready flag cleared with an answered waiter, and the reset
       value of the registered MSHR allocation flag. By reading, the first
       three change nothing at the ports (the index is used only with a free
       entry, the OR is covered in ``stat.busy`` by the busy MSHRs, and an
       allocation sets the ready flag again), and the fourth changes the
       first cycle after reset. The ``rec_wait`` proof now asserts the OR of
       the waiter valid bits, and that fault has not been run again.
   * - Layout (``make pnr``) and synthesis of the whole top
     - The whole top is timed only as assembled from unit netlists and is
       not laid out. Units are laid out one at a time (``make pnr
       UNIT=...``), whole up to about 60,000 cells after synthesis and the
       lane units at a reduced circulant size. With the port delays counted
       from the reference sink (section 13.1 of the functional
       specification), eu_ms_unload, eu_rec_arb, eu_patrol, eu_xor,
       eu_precheck at Z = 64 and eu_llr at Z = 128 pass their summaries, and
       ``make gate`` passes on each routed netlist. eu_ingress at Z = 64 places every cell
       with the placement reach of its unit setting, and failed setup by
       446.1 ps at WC after clock tree synthesis with delays counted from the
       clock pin, because its clock pin stood behind the macros. eu_rec
       reached global route with its status outputs failing setup by up to
       302.7 ps at WC. They now leave registers, and the run met at global
       route (+309.3 ps at WC) with no detailed route yet. eu_ms_write at
       Z = 64 failed at global route on its four input-to-output paths
       (-728.5 ps at WC), and without them it failed by 133.9 ps at global
       route on the output ``msg_raddr``, which is formed from flops through
       19 cells behind a late launch clock. eu_bf at Z = 32 and eu_ms_syn at
       Z = 64 met at global route and have no finished detailed route. These
       runs counted the port delays from the clock pin. eu_seq at 64 jobs was
       past the reach with its arrays in flops (84,924 cells) and is 46,192
       cells with them in macros. The other units have not been started on
       their present design. The README gives the figures (Place and Route),
       and section 13.8 of the functional specification the runs and the
       size at which each unit is laid out.
   * - Gate-level top test
     - ``make gate-top-x UNIT=eu_top_small`` (2,740 checks in 390 cycles,
       every replayed expectation compared) and ``make gate-top-data``
       (17,765 checks in 3,932 cycles, every expectation of the case file
       compared) passed on the netlists of the RTL of commit 6a1ac86. The
       runs use synthesis netlists without delays and carry no bound
       checker, and the X run covers the register setup and the clean
       codeword only. The large build has not run at gate level, where it
       takes the idle steps of the replay bench (``make gate
       UNIT=eu_top_large``).
   * - Unit benches at a reduced size
     - ``bf_array`` passes at ``LAYOUT_Z=32`` (``make test-bf_array
       LAYOUT_Z=32``, 19,318 checks), with its syndrome-weight bounds held
       within the 10-bit weight field of that size. No other unit bench has
       been run at a reduced size, and ``tb_lib_crc`` and
       ``tb_model_selftest`` run at Z = 256 only.
