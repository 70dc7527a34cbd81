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
* a DRAM AXI4 slave with latency, reordering between IDs and error injection
* a host model with TREADY patterns that reassembles completions by TID
* a scoreboard that predicts each job's outcome and status from the planes
  that the sequencer model delivered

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
enc_smoke           Encoder against a serial encoder, wrong lengths, full rate
out_smoke           Completion gate, clean path, guard, status beats, and decoded and
                    status completions against clean traffic at a 90 % host (4
                    sections)
out_smoke_small     The same with 2 sections
regs_large          Register reset values, access types, counters, interrupts and
                    the record error address
regs_small          The same for the small build
regs_header         The C header against the register document
accuracy_check      ``eu_ref_ms`` against an integer NumPy port of the min-sum decoder
                    on 12 codewords, and the floating decoder of section 3.3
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
=================== =================================================================

The case numbers are those of section 9.3 of the functional specification.
The top level cannot see the cycle in which a port hands an operation to the
record cache, so the tests of cases 3 to 5 sweep one operation over the
cycles around the other, one fresh block a step, and check the outcome of
every step.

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
(plane 0), +0.3 (plane 1) and -0.3 (plane 2), and a read gives 1 below its
threshold, so only the soft codes 0, 2, 3 and 7 occur.

The floating decoder uses a flooding schedule with at most 50 iterations,
stops on a zero syndrome, and takes the exact LLR of each code, which is the
log of the ratio of the probabilities of its voltage region for a zero and for
a one. The min-sum table holds each exact LLR times 1.5, rounded half away
from zero and limited to 15 in magnitude, with zero for the codes that cannot
occur. The offset is 1 and the iteration limit 20. The script prints the
table of each point.

The min-sum results come from ``eu_ref_ms`` in the Verilator bench
``dv/accuracy/tb_accuracy.sv``, which reads a case file and writes one result
line a codeword. An integer NumPy port of section 7.2 of the functional
specification decodes the codewords of ``accuracy_check`` and the first 20 of
each point of ``make accuracy`` again, and must agree with the model on
success, iterations, corrected bits and decisions. The case file is plain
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
``+CASES=<file>``. The results measured by ``make accuracy`` are given in the
following table.

===== ========= ============== ============== ===== ====== ======
Sigma Codewords Floating FER   Min-sum FER    Ratio Target Result
===== ========= ============== ============== ===== ====== ======
0.476 2,000     0.0235 (47)    0.3335 (667)   14.2  2      FAIL
0.478 2,000     0.0590 (118)   0.4890 (978)   8.3   2      FAIL
===== ========= ============== ============== ===== ====== ======

The points were found with ``scripts/accuracy.py sweep`` on 200 codewords a
point, which gave a floating FER of 0 at sigma 0.470 and 0.4725, 0.010 at
0.475 and 0.045 at 0.4775. The first 20 codewords of each point decode
identically in the model and the NumPy port. Other tables were tried with the
NumPy port on the first 100 codewords at sigma 0.476, as the following table
shows. The entry for scale 1.5 with offset 1 is the 2,000-codeword result
above.

===== ============= ======== ======== ========
Scale Table (0, 2)  Offset 0 Offset 1 Offset 2
===== ============= ======== ======== ========
1.0   6, 1          1.00     0.97     1.00
1.2   7, 2          1.00     0.30     1.00
1.5   9, 2          0.98     0.33     1.00
2.0   11, 3         1.00     0.76     0.62
3.0   15, 4         1.00     0.98     0.89
===== ============= ======== ======== ========
The runs ``top_large_xinit_s1`` and ``top_large_xinit_s2`` repeat smoke and
random on the large build from a random initial state, with seeds 1 and 2 for
both the test and the initial values. Their binary is built with Verilator
``--x-assign unique --x-initial unique`` and run with
``+verilator+rand+reset+2`` (``dv/xinit.mk``). A flop or checker that depends
on its value before the first reset edge fails these runs.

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
============================================================ ====================

5 Known Issues
--------------

The known issues and features not yet built are listed in the following
table. A test listed here runs in CI and is reported, but its failure does not
fail the run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Soft rung (``eu_llr``, ``eu_ms``)
     - Not built. A job that fails its last retry completes as uncorrectable,
       and reads of blocks over the break-even threshold start at the stored
       best offset without sensings.
   * - Rebuild (``eu_xor``)
     - Not built. Stripe groups in requests are accepted and ignored.
   * - Patrol (``eu_patrol``)
     - Not built, so the record error count and detected flag are written only
       by firmware.
   * - ``top_*_deadline_blocked``, ``top_*_table_full``
     - Known failing tests, listed in ``KNOWN_FAIL`` of the Makefile. When the
       channel holds ``desc_ready`` low past a job's deadline, the job whose
       descriptor is already offered on ``desc_*`` gets its deadline
       completion only after the channel accepts that descriptor, because
       ``eu_seq`` sends its end pulse and deadline status only after the issue
       pulse. Every other job in the die queues completes on time. An attempt
       to send the end pulse first completed the job on time but left job
       entries in use after the channel resumed, so it was not kept.
   * - Random initial state
     - Not in CI. A run of the large build with ``--x-initial unique`` and
       ``+verilator+rand+reset+2`` stops on the address-range assertion of an
       ``eu_ingress`` soft-store bank shortly after start, in every test tried
       (smoke, deadline, random, reset, protocol). The cause is not found yet,
       so CI runs from zero initial state.
   * - Min-sum accuracy
     - The requirement is missed at both points of section 3.3, by a factor
       of 8 to 14 against the allowed 2. The best table found leaves the
       min-sum frame error rate near 0.3 where the floating one is 0.02.
   * - Record cache cases 3 to 5
     - ``record_p1_hold``, ``record_p2_hold`` and ``record_port_order`` sweep
       the timing of one operation, but the top level cannot show that a step
       met the exact cycle pair of the model counterexample. Case 3 uses a
       firmware write in place of a set offset, because only the register port
       can be timed to the cycle.
   * - ``top_*_record_wb_error``
     - Needs REC_ERR_ADDR (0x0620), which is being added to the register
       file. The test fails on a register file that does not decode it.
   * - Random initial state in ``eu_bf``
     - The RAM checkers have no reset, so they sample the first clock edge,
       before any synchronous reset has taken effect. ``eu_ingress`` (slot
       store banks) and ``eu_out`` (result buffer) hold their RAM ports off
       during reset for this reason. ``eu_bf`` does not yet. With the smoke
       test on initial-state seeds 1 to 24, seeds 4, 15, 18, 19 and 21 fail
       ``a_raddr_range`` or ``a_waddr_range`` of its buffer RAMs
       (``g_buf[*].u_ram``, driven by ``ram_re``, ``ram_raddr``, ``ram_we``
       and ``ram_waddr``) at that edge. Seeds 1 and 2, used in CI, pass.
   * - Small-build bypass latency
     - ``top_small_bypass_latency`` runs with 8 jobs in recovery, not 32,
       because the small build's 10 normal slots would otherwise hold clean
       reads back for want of a slot rather than test the bypass path.
   * - Test run time
     - The large build simulates about 785 cycles a second
       (``top_large_throughput``, 16,146 cycles in 20.6 s on a shared 8-core
       machine). The per-landing CI time has not been measured at this speed.
   * - Coverage, formal and mutation targets
     - Not built. They join CI once every unit runs at the top level.
   * - Layout (``make pnr``) and synthesis of the whole top
     - Not run. Units are synthesized one at a time (``make synth UNIT=...``),
       with the results in the README.
