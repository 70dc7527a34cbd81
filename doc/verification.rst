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
needs the Debian package ``rumur``.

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
lib_fifo            FIFO and skid buffer against a queue, with backpressure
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
out_smoke           Completion gate, clean path, guard, status beats (4 sections)
out_smoke_small     The same with 2 sections
regs_large          Register reset values, access types, counters and interrupts
regs_small          The same for the small build
regs_header         The C header against the register document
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
=================== =================================================================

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
   * - Record checks after a guard failure
     - Not written. ``zero_syndrome`` checks the guard and the next rung but
       not that the best offset is left unchanged.
   * - Record cache corner tests
     - Not written at the top level: a miss behind an unacknowledged
       write-back of the same block, and the directed cases taken from the
       Murphi counterexamples (section 9.3 of the functional specification).
       They ran only in a bench outside the repository.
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
