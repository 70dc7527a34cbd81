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
precheck verdict and the bit-flipping decoder. A min-sum class exists for the
coming soft rung and is checked only by its own self-test.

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

=============== ==================================================================
Target          What it runs
=============== ==================================================================
``make lint``   Verilator ``-Wall`` and slang on both builds
``make test``   The code-table checks, every unit test and every top-level test
``make elab``   Yosys ``read_slang`` on both builds, with no latch and no problem
                reported by ``check -assert``
=============== ==================================================================

``make model`` runs the two Murphi models of the record cache outside CI. It
needs the Debian package ``rumur``. ``make accuracy`` runs the min-sum
accuracy comparison of section 3.3, also outside CI.
``make pnr UNIT=<unit>`` lays out one unit and ``make gate UNIT=<unit>``
simulates its routed netlist (section 3.4), both outside CI.

3 Tests
-------

3.1 Unit tests
~~~~~~~~~~~~~~

The unit tests are listed in the following table. Only the hardest unit, the
bit-flipping decoder, has a testbench written against the reference model. The
other unit benches are smoke benches of their designers and check against
independent computations written in the bench.

=================== =================================================================
Test                Checks
=================== =================================================================
code-check          Structure, girth, encoder solvability and regeneration of the
                    code table
lib_fifo            FIFO and skid buffer against a queue, with backpressure, in the
                    flop form and in the RAM-backed form used over 4,096 bits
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
bf_array_single     One eu_bf against the model, bit for bit, with backpressure, and
                    its throughput
bf_array            Four eu_bf instances against the model, bit for bit, with and
                    without the dispatch keep bit
ingress_smoke       Slot store, credits, failed and drained planes, precheck verdicts
seq_kinds           ``eu_seq`` (64 jobs, 32 dies, 1 accumulator) against bench models of
                    the read channel, the decoders, ``eu_out``, the record cache,
                    ``eu_xor`` and ``eu_patrol``: host ladder outcomes, a rebuild from
                    clean and decoded members, an aborted rebuild whose held member is
                    ended by the sweep, a guard failure of the rebuilt codeword, patrol
                    results, a patrol read waiting while a host read holds its die, a
                    patrol request beside a host request held at the host limit, and
                    host and patrol deadlines, with every slot released exactly once
xor_unit            eu_xor with 2 accumulators against models of the sequencer, of the
                    member sections of eu_out and of the slot store: stripes of 2 to
                    32 members, failed members, ended parents, groups without another
                    member, bursts of queued rebuilds and reset mid-rebuild, with the
                    rebuilt beats against the bench XOR of the members and the K rule
xor_unit_small      The same with 1 accumulator and 64 jobs
enc_smoke           Encoder against a serial encoder, wrong lengths, full rate
out_smoke           Completion gate, clean path, guard, status beats, and decoded and
                    status completions against clean traffic at a 90 % host (4
                    sections). Member results on the member port, also while it
                    stalls, end pulses of member and patrol jobs, and rebuilt
                    codewords with the rebuild path
out_smoke_small     The same with 2 sections
regs_large          Register reset values, access types, counters, interrupts and
                    the record error address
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
                    checking the taken request, routing and one answer a request
=================== =================================================================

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
parity_errors       Errors confined to parity bits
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
random_s1           Random traffic with backpressure and errors, seed 1
random_s2           Random traffic with backpressure and errors, seed 2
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
=================== =================================================================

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
====================== ==============================================================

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
offered more than 2,000 cycles after an earlier member was erased. A member
of a parent that ended by its deadline may still issue reads for up to 20,000
cycles, and such reads are counted rather than predicted. The iteration and
corrected-bit fields of an uncorrectable rebuild that had no rebuilt codeword
are not checked, because section 10.2 of the functional specification does
not give them.

3.2.2 Patrol tests
''''''''''''''''''

Every patrol test ends its pass by reading PATROL_STATUS, IRQ_STATUS and the
patrol counters, and reads the record of every listed block through REC_CMD
and from the DRAM after a flush.

The figures of the deadline bound and of the small-build throughput, measured
with seed 1, are given in the following table.

====================================== ============================== ============== ======
Target                                 Figure                         Requirement    Result
====================================== ============================== ============== ======
``make test-top_large_deadline_bound`` Worst margin 21.91 us          0 us or more   PASS
``make test-top_large_deadline_bound`` Patrol wait worst 1 sensing    At most 1      PASS
``make test-top_small_deadline_bound`` Worst margin 18.82 us          0 us or more   PASS
``make test-top_small_deadline_bound`` Patrol wait worst 1 sensing    At most 1      PASS
``make test-top_small_throughput``     1.395 M codewords a second     1.0 M          PASS
====================================== ============================== ============== ======

The runs ``top_large_xinit_s1`` and ``top_large_xinit_s2`` repeat smoke and
random on the large build from a random initial state, with seeds 1 and 2 for
both the test and the initial values. Their binary is built with Verilator
``--x-assign unique --x-initial unique`` and run with
``+verilator+rand+reset+2`` (``dv/xinit.mk``). A flop or checker that depends
on its value before the first reset edge fails these runs.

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
W (``ACC_TABLE``) and the offset (``ACC_OFFSET``) are register settings, and
the iteration limit is 20. The script prints the exact LLRs and the table of
each point.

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
at once. The results measured by ``make accuracy`` with d = 0.3, S = 8, W = 2
and offset 1 are given in the following table.

===== ===== ========= ============ ============ ===== ====== ======
Sigma d     Codewords Floating FER Min-sum FER  Ratio Target Result
===== ===== ========= ============ ============ ===== ====== ======
0.476 0.3   2,000     0.0235 (47)  0.2760 (552) 11.7  2      FAIL
0.478 0.3   2,000     0.0590 (118) 0.4890 (978) 8.3   2      FAIL
===== ===== ========= ============ ============ ===== ====== ======

The points were found with ``scripts/accuracy.py sweep`` on 200 codewords a
point, which gave a floating FER of 0 at sigma 0.470 and 0.4725, 0.010 at
0.475 and 0.045 at 0.4775. The model and the NumPy port agree on every one of
the 4,000 codewords (``scripts/accuracy.py compare`` on each shard). With
``ACC_TABLE="9 2"`` the min-sum FER at sigma 0.476 is 0.3335 (667). At sigma
0.478 both settings give the same result.

3.3.1 Table search
''''''''''''''''''

Settings were searched with ``scripts/accuracy.py search``, which decodes the
same codewords with the NumPy port for every candidate. A candidate stops once
it reaches the error count given by ``--stop``, so a count of 35 below means
that many errors before the end. The best candidate of each read spacing is
given in the following table, together with the floating FER of the same
codewords.

===== ==== ============ ====== ====== ============== =================
Sigma d    Floating FER S, W   Offset Min-sum errors Min-sum codewords
===== ==== ============ ====== ====== ============== =================
0.470 0.20 0.14         9, 2   1      35             50
0.473 0.25 0.04         9, 2   1      35             79
0.476 0.30 0.04         8, 2   1      24             100
0.476 0.30 0.04         9, 2   1      28             100
0.476 0.35 0.01         8, 2   1      11             100
0.476 0.40 0.01         7, 2   1      22             100
0.476 0.50 0.11         11, 3  1      35             40
===== ==== ============ ====== ====== ============== =================

A weak magnitude of 2 with offset 1 was best at every spacing but 0.5. At
d = 0.3 on 60 codewords, offsets 0, 2 and 3, weak magnitudes of 1, 3 and 4 and
strong magnitudes of 6, 12 and 15 were all worse (``--strong 6 9 12 15 --weak
1 2 3 4 --offsets 0 1 2 3 --stop 30``). A wider spacing lowers both error rates at a
given sigma, but the ratio does not fall. A narrower spacing raises the
floating FER above 0.1 while the min-sum FER is still above 0.4.

3.3.2 Failed frames
'''''''''''''''''''

``scripts/accuracy.py diagnose`` decodes one point with the NumPy port, lets
the failed frames run on past the limit, and records the unsatisfied checks
after every iteration. Its ``--msg-limit``, ``--post-limit`` and
``--float-offset`` options change the saturation or decode without
quantisation. They exist for analysis only and do not describe ``eu_ms``. The
results at sigma 0.476 and d = 0.3 are given in the following table.

================================================== ============ ===========
Decoder on the first 100 codewords                 Frame errors Late jumps
================================================== ============ ===========
Floating sum-product, flooding, 50 iterations      4            -
Specified min-sum, S 8, W 2, offset 1              24           0
The same with 30 iterations                        20           -
The same with 40 iterations                        17           -
Specified min-sum, S 9, W 2, offset 1              28           5
8-bit variable messages, S 8, W 2, offset 1        24           0
Offset min-sum without quantisation, offset 0.3    48           0
Offset min-sum without quantisation, offset 0.5    21           0
Offset min-sum without quantisation, offset 0.8    25           0
================================================== ============ ===========

The iteration limit is 20 unless stated, and the offsets without quantisation
are in nats. A late jump is a frame that falls to 10 or fewer unsatisfied
checks within 20 iterations and later rises above 100.

No failed frame converged to a wrong codeword. Successful frames of the
specified decoder take 11.9 iterations on average. Every one of its 24 failed
frames still has 20 or more unsatisfied checks at iteration 20 (482 in the
median), and 20 of them are decoded by the floating decoder. A limit of 40
iterations recovers 7 of them, so the limit accounts for a small part of the
gap.

The late jumps of the table with S = 9 follow from the variable message being
saturated to 31 before the posterior is rebuilt from it. One wrong check
message then removes the evidence of the other layers from a bit, and the
error spreads through the other 33 or 34 bits of each of its checks. On the
first 60 codewords, S = 9 gave 16 frame errors with the specified saturation
and 12 with 8-bit messages. With S = 8 the saturation costs nothing
measurable.

Offset min-sum without any quantisation is five times worse than the floating
decoder on the same frames, and the specified decoder is close to it. The
largest part of the gap therefore comes from the min-sum approximation at a
check-node degree of 34 and 35. The floating FER rises from 0 to 0.06 between
sigma 0.4725 and 0.478 (about 0.1 dB), so a loss of a few hundredths of a dB
already costs more than the allowed factor of 2.

3.4 Gate-Level Checks
~~~~~~~~~~~~~~~~~~~~~

``make gate UNIT=<unit>`` simulates the routed netlist that ``make pnr`` leaves
for the unit. Icarus runs it with the ASAP7 RVT cell models of the flow, whose
UDP flops start unknown, in the bench ``dv/gate/tb_gate_<unit>.sv``. Reset is
held for 8 cycles with unknown inputs in the first four. After reset every
valid, ready, event and status output must be known, with the valids and
events low, and it must stay known through a short directed sequence. The benches of the
following table are set up.

============== ================================================================
Bench          Directed sequence after reset
============== ================================================================
``eu_patrol``  A pass over an empty list, which must end at once with one pass
               event, PASSES at one and no request. The request fields are
               checked for known values whenever a request is valid.
``eu_rec_arb`` Random traffic from both clients and from the server port, where
               a shown request must hold until taken, the readies and the route
               bit must follow the shown client, neither waiting client may be
               served twice in a row while the other waits, and responses must
               reach the client named by the route bit with that bit cleared
============== ================================================================

For eu_patrol ``make gate`` also runs the unit bench ``tb_patrol`` (large
parameters, seed 1) against the routed netlist in Verilator. A shell with the
unit's own ports (``dv/gate/eu_patrol_shell.sv``) holds the netlist, whose top
is renamed, and ``dv/gate/asap7_dff.v`` models the flops, because Verilator
takes no UDP table. Every flop starts from a seeded random value in this run.

The gate-level checks are unit-level checks. They are not the top-level test
on a synthesized netlist that the release requires, which has not been run.
A longer sequence from unknown state cannot be run in Icarus, because the
cursor fields of eu_patrol are not reset and the cell models carry an unknown
value through the load logic of a cursor (a reconverging select), so a
cursor stays unknown after it takes an entry. The Verilator run covers those
sequences from random initial values, and it cannot show an unknown value.
No timing is simulated (the cell models are run without delays).

4 Cover Points
--------------

The cover points of the test plan are the following. Each names the test that
reaches it.

============================================================ ====================
Cover point                                                  Test
============================================================ ====================
Clean bypass with the host ready and with backpressure       smoke, random_s1
Clean reader and bulk reader competing for a bank            bypass_latency
Bank write queue full (TREADY low)                           bypass_latency
Decode succeeding at 0, 1 and several iterations             decode, bf_array
Decode stopped by the iteration limit and by the stall rule  bf_array
Guard failure after decoder success                          zero_syndrome
Retry at each table entry                                    retry
Uncorrectable after the last retry                           retry
Deadline in die queue, FIFO, decoder, record miss, planes    deadline
Gate claim lost by a late result                             deadline
Record hit, miss, merge into a miss, write-back wait         record_race
Miss behind a write-back whose B response is held            record_wb_wait
Record write-back error response                             record_wb_error
DRAM error response                                          dram_error
Every protocol error kind                                    protocol
Reset with jobs in every rung                                reset
Host read offered during a patrol sensing of its die         patrol_preempt
Patrol pages marked by decode, erased and failed reads       patrol_count
Listed block skipped for its detected flag                   patrol_skip
Patrol list longer than the cursors                          deadline_bound
Rebuild with K (odd stripe) and without (even stripe)        rebuild_odd, rebuild_even
Rebuild of the parity member                                 rebuild_odd
Rebuild ended by a failed member and by erased members       rebuild_second_fail, rebuild_erased1
Parent deadline with members in flight, accumulator reuse    rebuild_deadline_reuse
Reset mid-rebuild                                            rebuild_reset
============================================================ ====================

5 Known Issues
--------------

The known issues and features not yet built are listed in the following
table. A test listed here runs in CI and is reported, but its failure does not
fail the run (``KNOWN_FAIL`` of the Makefile).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Drain of ended jobs behind ``eu_ms``
     - A job ended by its deadline while its soft decode runs or waits keeps
       its entry and soft slot until ``eu_ms`` reaches the iteration limit on
       it (11,240 cycles a decode), which section 8 of the functional
       specification allows but does not bound. On the small build, with one
       ``eu_ms``, ``top_small_deadline_bound`` measured the job table empty
       11,572 cycles (seed 1) and 31,692 cycles (seed 2) after every job had
       completed, so the test waits up to 60,000 cycles for it before its idle
       check. ``eu_ms`` does not abandon the decode of an ended job.
   * - Patrol checks at the ports
     - A cursor checks DIE_IDLE when it requests, which the ports do not show.
       The patrol model therefore only requires an idle cycle of the die at
       the channel since its last patrol read, and cannot see a host
       descriptor that waits in the block's own die queue. PATROL_CTRL.STOP
       and the Lost result (a patrol job ended by its deadline) have no test.
   * - Min-sum accuracy
     - The requirement is missed at both points of section 3.3, by a factor
       of 8 to 12 against the allowed 2, with d = 0.3, S = 8, W = 2 and
       offset 1. Unquantised offset min-sum is about five times worse than
       the floating decoder at sigma 0.476, so no table or offset setting is
       expected to close the gap.
   * - Record cache cases 3 to 5
     - ``record_p1_hold``, ``record_p2_hold`` and ``record_port_order`` sweep
       the timing of one operation, but the top level cannot show that a step
       met the exact cycle pair of the model counterexample. Case 3 uses a
       firmware write in place of a set offset, because only the register port
       can be timed to the cycle.
   * - ``top_large_backpressure``, ``top_small_backpressure``
     - Known failing. The test was written before the Soft rung joined the
       ladder and expects its heavy jobs to end uncorrectable within a 60 us
       deadline. They now also take the Soft rung, and 83 of 800 jobs (large)
       end by their deadline instead, the latest 483 cycles after it with the
       guard register at zero. The idle check then reads 2 job entries in use
       (1 on the small build). A probe run that kept polling JOBS saw them
       freed about 10,500 cycles later, which matches an ``eu_ms`` decode of
       an ended job running to its 20-iteration limit before its result is
       dropped, so the entries drain as section 8 of the functional
       specification allows, later than the idle check waits.
   * - ``top_small_upfront_soft``
     - Known failing. The scoreboard agrees with the block on every
       completion, but one page that the test expects ``eu_ms`` to correct
       (tag 5) is not corrected by the reference model either on the small
       build, whose die-model draws differ from the large build's, and goes
       on to the Soft rung and uncorrectable. The test's choice of page has to
       come from the model rather than from a fixed plan.
   * - ``eu_ms`` hazard handling
     - Reads of a column with a write pending stall and never take a
       forwarded value (section 7.4 of the functional specification gives the
       reason).
   * - Random initial state
     - Run on the large build only (``top_large_xinit_s1`` and ``_s2``), to
       save CI time.
   * - Timing of eu_rec and eu_ms
     - Negative setup slack before placement after two attempts or more
       (eu_rec -160.2 ps, eu_ms as a whole -1,831.2 ps on unbuffered
       high-fanout nets at its macro pins), and input-to-output paths kept in
       eu_ingress (read-port grants), eu_rec (request readies), eu_patrol
       (``die_idle`` to ``req_valid``) and eu_rec_arb (unbuffered requests).
       The README gives the figures and reasons (Synthesis).
   * - Rebuild and patrol cases without a test
     - No test has a member on a block over the break-even threshold (a
       member read with sensings), a member released by min-sum, a
       stripe-group write during a rebuild, PATROL_CTRL.STOP or a patrol job
       that ends Lost, and the rebuild and patrol tests run on seed 1 only
       (``deadline_bound`` also on seed 2 outside CI). A guard failure of a
       rebuilt codeword raises the miscorrection event like a decoded one.
       ``eu_patrol`` withdraws a patrol request when its die stops being idle
       before the handshake, which ``eu_seq`` accepts but the valid and ready
       rule of the top-level ports would not.
   * - Coverage, formal and mutation targets
     - Not built. Every unit now runs at the top level, so these targets are
       due, and none is built yet.
   * - Layout (``make pnr``) and synthesis of the whole top
     - The whole top is neither synthesized nor laid out. Units are
       synthesized one at a time (``make synth UNIT=...``) and laid out one
       at a time (``make pnr UNIT=...``), and only units under 35,000 cells
       can be laid out on the build machine, so eu_regs and every larger unit
       have no layout. eu_rec_arb and eu_patrol are routed with no DRC
       violation and fail their summaries on input-to-output paths only,
       which carry 3000 ps of boundary delay in a 2500 ps cycle (eu_rec_arb
       -768.8 ps at WC and -629.8 ps at BC, eu_patrol ``die_idle`` to
       ``req_valid`` -844.5 ps at WC and -663.9 ps at BC). No layout can
       close these paths under the unit constraints. No synthesized netlist
       has run a top-level test. The gate-level checks
       of section 3.4 are unit-level only. The README gives the figures
       (Place and Route).
