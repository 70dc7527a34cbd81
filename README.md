# Eupheme-LDPC

Eupheme-LDPC is a NAND read-recovery subsystem in SystemVerilog for an
eight-channel enterprise SSD controller. It screens every 4 KiB QC-LDPC
codeword (rate 0.89, Z = 256, 16 x 145 base matrix) with its syndrome and two
CRC-16s while the codeword streams in at 512 bits a cycle, lets clean codewords
bypass decoding, and sends the others through bit-flipping decoding, re-reads
at retry offsets, soft sensing with layered min-sum decoding, and die-parity
rebuild from the other members of a stripe. Patrol reads check fully
programmed blocks on idle dies and keep a count of pages with errors for each
block. It keeps up to 256 jobs in flight and runs on one 400 MHz clock.
The detect-first method follows "CDF-LDPC: A New Error Correction Method
for SSD to Improve the Read Performance".

```
 req ──> eu_seq <──> eu_rec <──> AXI4 DRAM          enc in ──> eu_enc ──> enc out
           │  ^  \──> desc out (die credits in, slot credits out)
           v  │
 rd in ─> eu_ingress ─> eu_precheck ─(verdict)─> eu_seq, eu_out
           │  slot store ──(clean port)──────────────> eu_out ─> host out
           └─(bulk port)─> eu_bf x4 ─────────────────> eu_out ─> eu_xor ─> eu_out
                      ├──> eu_llr ─> eu_ms x2 ───────> eu_out
                      └──> eu_xor (clean stripe members)
 eu_patrol ──> eu_seq                 APB4 ──> eu_regs ──> every unit
```

## Features

* Syndrome, both CRC-16s (polynomial 0xd175 in Koopman's notation, initial
  value 0xFFFF) and erased-page detection on every hard plane, with the
  verdict four cycles after the last beat for a zero syndrome.
* Clean bypass from the input slot to the host through a completion gate that
  allows exactly one completion a job.
* Slot store of four single-port banks with read priority and per-bank write
  queues, slot pools for normal, soft and rebuild reads, and per-pool transfer
  credits to the channel sequencer.
* Four bit-flipping decoders (one in the small build), bit-exact to the
  reference model, with two buffers each. The next codeword loads into a
  buffer word by word behind the unload of the last result.
* Soft reads with two extra sensings, combined into 3-bit codes and mapped to
  5-bit LLRs through 64 programmable tables chosen by page type and block
  record.
* Two layered min-sum decoders (one in the small build) with 256 lanes, one
  circulant a cycle, 6-bit check messages and 8-bit posteriors, bit-exact to
  the reference model. The check node takes a log-sum of table weights in
  half-bit steps around the two least inputs, less a register offset. A
  pending-write scoreboard over all 145 columns forwards a posterior from the
  write pipeline or stalls, and early stop is exact.
* CRC miscorrection guard on every decoded result before it leaves.
* Job table with per-die descriptor queues, die credits, the Hard, Retry,
  Soft and Rebuild rungs of the recovery ladder, the up-front soft read of
  blocks over the break-even threshold, deadlines and safe reuse of ended
  jobs. Reads with sensings wait in eu_seq, off their die's queue, while the
  soft slots held for eu_ms leave no room, so the die's clean reads still
  leave.
* Die-parity rebuild of a codeword that fails its Soft rung, over stripe
  groups of up to 32 member dies, with two accumulators (one in the small
  build), at most four member jobs an accumulator in flight on reserved job
  entries and rebuild slots, and the CRC guard on every rebuilt codeword.
* Patrol over a firmware list of blocks with eight cursors (two in the small
  build), one hard sensing at a time on idle dies only, and a page error count
  and detected flag written to the block record after each block.
* Write-back block-record cache with 16 misses outstanding over AXI4, checked
  by two Murphi models (`make model`).
* Write-path encoder producing CRCs and dual-diagonal parity at full rate.
* APB4 registers, interrupts and statistics, with a C header
  (`include/eu_ldpc_regs.h`).

## Builds

The two shipped builds are `eu_top_large` (eight channels) and `eu_top_small`
(four channels), which differ only in parameters of `eu_top`. The small build
has one eu_bf, one eu_ms, 64 jobs, 16 hard-plane slots of which 2 also hold
soft planes, one stripe accumulator, two patrol cursors and a 512-entry
record cache. Both parameter
sets are tabled in the functional specification, section 1.

## Folders

| Folder     | Contents |
|------------|----------|
| `rtl/`     | Design, one folder a unit, with `.f` file lists (`rtl/eu_large.f`, `rtl/eu_small.f`, `rtl/eu_checkers.f`) |
| `dv/`      | Reference model, top-level environment and tests, unit and gate-level benches |
| `doc/`     | Functional specification, interface description, registers, records, design review, verification plan |
| `model/`   | Murphi models of the record cache |
| `syn/`     | Synthesis, layout and timing scripts |
| `scripts/` | Code-table generators and the accuracy script |
| `include/` | Register header |

## Use

CI runs `bash .ci/run`, which runs `make test` with `make lint`, `make elab`,
`make formal` and `make mutants` beside it, then `make coverage` on the data
of the `make test` runs, and prints the wall time of each part and the 15
slowest tests. The benches compile through ccache with the cache in
`build/ccache`.

| Target      | Runs |
|-------------|------|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | Code-table checks, unit tests and top-level tests, including the macro-model builds from random initial state; ends with `N passed, M failed` |
| `make coverage` | Line, branch and cover-point coverage of the RTL merged over the `make test` runs; fails below 90 % of the lines or branches or on an unreached cover point that is not a listed gap (`dv/coverage/known_gaps.txt`) |
| `make elab` | Yosys elaboration of both builds, failing on latches and netlist problems |
| `make mutants` | 31 one-line RTL faults (30 drawn, one found after the draw), each in a copy of the tree against its test; fails on a survivor that is neither proved equivalent nor waived |
| `make formal` | SymbiYosys proofs at reduced sizes, each with a cover run |
| `make formal-full` | The proofs again at larger sizes, two at a time with 600 s and 3 GB a run; fails on a run that times out (outside CI) |
| `make model`| Record-cache Murphi models (outside CI, needs the `rumur` package) |
| `make accuracy` | Min-sum accuracy against a floating-point sum-product decoder, 2,000 codewords at each of two points (outside CI, NumPy) |
| `make synth UNIT=eu_bf` | ASAP7 synthesis and slow-corner timing of one unit (outside CI) |
| `make synth UNIT=eu_top_large` | Slow-corner setup and fast-corner hold timing of a build's top assembled from unit netlists, `UNIT=eu_top_small` for the small build and no UNIT for both (outside CI) |
| `make timing UNIT=eu_ms` | Buffered register-to-register and input-to-register timing of the netlist of `make synth` (outside CI) |
| `make pnr UNIT=eu_patrol` | ASAP7 layout of one unit with a pass or fail summary (outside CI); `LAYOUT_Z=<z>` lays a lane unit out at a reduced circulant size |
| `make clock-latency` | Clock latency table `syn/clock_latency.txt` of the passed layouts in `build/pnr` (`PNR_DIR`), which the assembled-top hold timing reads (outside CI) |
| `make gate UNIT=eu_patrol` | Routed netlist of one unit in Icarus from unknown state, and against its unit bench where one is set up (outside CI) |
| `make gate UNIT=eu_top_small` | Whole small-build netlist of `make synth UNIT=eu_top_small` in Icarus on the replay bench, once from seeded flop and macro values against the model's outputs and once from unknown state with the PDK flops (outside CI) |
| `make test-macro-all` | Every top-level case on both macro-model builds from random initial state, 113 runs with one log each in `build/macro_all`; ends with `N passed, M failed` (outside CI) |
| `make lint-unit UNIT=eu_bf LAYOUT_Z=32` | Verilator, slang and Yosys elaboration of one unit, at a reduced circulant size when `LAYOUT_Z` is given |
| `make accuracy-screen` | Screening of the min-sum rule in the NumPy port on the screening seed (outside CI) |
| `make test-seeds` | Every top-level test again on seeds 2 to 5 (`SWEEP_SEEDS`), two runs at a time on the `make test` binaries, with one log a run under `build/seeds`; ends with `N passed, M failed` (outside CI) |

The tools are the ones of the machine image: Verilator 5.052, slang, Yosys
with `read_slang`, SymbiYosys, eqy, OpenSTA, Icarus Verilog 13 (gate-level
runs) and the OpenROAD flow scripts with ASAP7. The accuracy scripts use NumPy (Debian package `python3-numpy`), and
the benches ccache (Debian package `ccache`), both installed by `.ci/run`.

## Measured Results

The figures of the following table were measured on the 8-core build
machine. Each names the make target that measured it.

| Figure | Value | Target | Measured by |
|--------|-------|--------|-------------|
| Clean bypass, worst first host beat after the last input beat, 32 jobs in recovery (large and small) | 11 cycles | 12 | `make test-top_large_bypass_latency`, `make test-top_small_bypass_latency` |
| Clean bypass, worst last host beat after the last input beat, 32 jobs in recovery (large and small) | 75 cycles | 80 | `make test-top_large_bypass_latency`, `make test-top_small_bypass_latency` |
| Large build, every codeword in error, 4.34 model iterations on average | 5.368 M codewords/s | 3.5 M | `make test-top_large_throughput` |
| Small build, every codeword in error, 4.15 model iterations on average | 1.395 M codewords/s | 1 M | `make test-top_small_throughput` |
| Large build, every codeword in error, half at one and half at nine model iterations (5.00 on average) | 4.249 M codewords/s | 3.5 M | `make test-top_large_throughput_bimodal` |
| Small build, every codeword in error, half at one and half at nine model iterations (5.00 on average) | 1.078 M codewords/s | 1 M | `make test-top_small_throughput_bimodal` |
| eu_bf cycles a codeword at 4.56 model iterations | 324.6 | 400 (small), 457 (large) | `make test-bf_array_single` |
| eu_bf cycles a codeword, 30 codewords at 1 model iteration and 30 at 9 (iteration limit 9, every one a success), two of each in turn | 345.3 | 400 (small), 457 (large) | `make test-bf_array_single` |
| Large build simulation speed, 16,146 cycles on a shared 8-core machine | 785 cycles/s | | `make test-top_large_throughput` |
| eu_ms cycles a codeword at 5 and at 20 model iterations, one codeword at a time | 3,043 and 11,242 | | `make test-ms_unit` |
| Host reads of blocks over the break-even threshold, 4 us a sensing (large and small) | 1.83 M codewords/s | 1.8 M (input bound) | `make test-top_large_soft_rate`, `make test-top_small_soft_rate` |
| Deadline bound, random traffic through every rung with patrol running and the host at 90 % acceptance, DEADLINE_GUARD 20 us, worst margin before the deadline (large, small) | 18.44 us, 18.92 us | 0 or more | `make test-top_large_deadline_bound`, `make test-top_small_deadline_bound` |
| Deadline bound, worst wait of a host read behind patrol sensings (large and small) | 1 sensing | at most 1 | `make test-top_large_deadline_bound`, `make test-top_small_deadline_bound` |
| Min-sum frame error rate against floating sum-product, sigma 0.476 and 0.478, 2,000 codewords each on seeds 103 and 104 that no screening saw, log-sum check node, layers in the most-shared order (reference model, bit-exact to eu_ms in `make test-ms_unit`), table 15/4, offset 0 | 0.0455 against 0.0240, 0.1205 against 0.0545 (ratios 1.90 and 2.21) | at most 2 x | `make accuracy` |
| RTL line and branch coverage merged over every `make test` run of both builds, after the listed exclusions | 95.0 % of lines (2,115 of 2,226), 97.8 % of branches (1,352 of 1,382) | 90 % each | `make coverage` |
| Large build assembled from its unit netlists of the RTL of commit 6a1ac86, slow corner, 2500 ps, 1500 ps port delays, worst setup slack and failing endpoints | +57.4 ps (`req_valid` port to a job table register), 0 | 0 or more | `make synth UNIT=eu_top_large` |
| Small build assembled from its unit netlists of the RTL of commit 6a1ac86, the same constraints | +154.3 ps (`enc_in_tvalid` port to a staging macro), 0 | 0 or more | `make synth UNIT=eu_top_small` |
| Small build of the RTL of commit 6a1ac86, fast corner, ideal clock at every unit sink, earliest change at every unit input against the 25 ps input minimum and hold to the top outputs, worst hold slack and failing pins | +0.4 ps (`req_tag` port to eu_seq), 0 of 17,066 unit input pins and 1,425 top outputs | 0 or more | `make synth UNIT=eu_top_small` |
| Large build of the RTL of commit 6a1ac86, the same hold run | +0.4 ps (`req_tag` port to eu_seq), 0 of 22,779 unit input pins and 1,425 top outputs | 0 or more | `make synth UNIT=eu_top_large` |
| `bash .ci/run` in a fresh clone of commit 9691012 with an empty HOME and CI=true, 8 cores, no other job (27 min 39 s for commit 8953571) | 9 min 57 s wall | 30 min | `bash .ci/run` |
| Tests of `make test` in that run | 160 passed, 0 failed | all pass | `make test` |
| Formal runs and mutants in that run | 36 formal runs passed, 29 mutants killed, 1 proved equivalent, 1 waived | no survivor, at most 2 waived | `make formal`, `make mutants` |
| Top-level cases on both macro-model builds from random initial state, each from the seed of its test, RTL and testbench of commit 826da47 | 111 passed, 0 failed (60 small, 51 large) | all pass | `make test-macro-all` |
| Small build netlist of the RTL of commit 6a1ac86 from X with the PDK flops, register setup and a clean codeword, every control output known every cycle after reset and every replayed expectation compared (Icarus compile 5 min 12 s at 8.49 GB, run 9 min 21 s at 2.53 GB beside the data run) | pass, 2,740 checks, 390 cycles | pass | `make gate-top-x-build UNIT=eu_top_small`, `make gate-top-x UNIT=eu_top_small` |
| Small build netlist of the RTL of commit 6a1ac86, `gate_ladder` replay from seeded flop and macro values, every host beat and completion against the model and every expectation of the case file compared (Icarus compile 3 min 52 s at 8.12 GB, run 1 h 59 min at 3.43 GB beside a detailed route) | pass, 17,765 checks, 3,932 cycles | pass | `make gate-top-data-build UNIT=eu_top_small`, `make gate-top-data UNIT=eu_top_small` |

Synthesis of every unit, the timing of both builds assembled from unit
netlists and the reduced sizes used for layout are given in the functional
specification, section 13.

## Place and Route

The block is far past the reach of one layout run (about 60,000 cells after
synthesis), so `make pnr` lays it out unit by unit from
one configuration (`syn/config.mk` with `syn/pnr.mk`) and one SDC
(`syn/constraint.sdc`). eu_rec, eu_regs, eu_xor, eu_patrol and eu_rec_arb are
laid out whole at the large build's size, eu_seq at the small build's 64
jobs, the lane units at the reduced circulant size that their make target
gives, and eu_ms by its four engines, of which eu_ms_unload fits whole at
full size. The reasons and the cell counts are in
the functional specification, sections 13.7 and 13.8.

The following table gives the result of each `make pnr` run. Slacks are in
ps at the slow (WC) and fast (BC) corners, and cells are counted after layout
without fill and tap cells. A unit with no figures has not passed layout.
The port delays are those of the functional specification, section 13.1:
1500 ps maximum, and a minimum of 25 ps on every input and -25 ps on every
output, counted from the unit's reference sink (its earliest register clock
pin) once its clock tree is built. A row marked "earlier constraints" gives a
run in which the port delays counted from the clock pin, and the unit has not
yet been laid out again. The clock latency of each unit laid out with the
present constraints, with that of its reference sink, is in
`syn/clock_latency.txt`. The rows with figures were laid out on the tree of
commit 2d8b22e (eu_ms_unload on 23e58c5, eu_xor on 6a1ac86), and later
commits change no source of those units.

| Unit | Cells | Utilization | Setup WNS WC | Hold WNS WC | Setup WNS BC | Hold WNS BC | DRC | Routed nets | Summary | Measured by |
|------|-------|-------------|--------------|-------------|--------------|-------------|-----|-------------|---------|-------------|
| eu_rec_arb | 1,893 | 33.2 % | +368.8 | +39.7 | +729.4 | +31.9 | 0 | 2,053 of 2,053 | pass | `make pnr UNIT=eu_rec_arb` |
| eu_patrol | 11,800 | 42.8 % | +93.7 | +39.3 | +591.8 | +28.3 | 0 | 13,274 of 13,274 | pass | `make pnr UNIT=eu_patrol` |
| eu_xor | 41,427 | 42.3 % | +154.1 | +35.4 | +588.5 | +12.2 | 0 | 44,716 of 44,716 | pass | `make pnr UNIT=eu_xor` |
| eu_rec | | | | | | | | | not complete: with the status outputs from registers the run meets at global route (+309.3 ps setup at WC, was -302.7 ps), and the detailed route was not run | `make pnr UNIT=eu_rec` |
| eu_regs | | | | | | | | | not complete: the 28 % core of `syn/pnr.mk` reached global route (setup +1.28 ps at WC) and no detailed route has finished; every output now leaves a flop, and that design has not been laid out | `make pnr UNIT=eu_regs` |
| eu_seq (64 jobs) | | | | | | | | | not run: 84,924 cells after synthesis with its arrays in flops, past the reach of one run; with the three arrays in macros it is 46,192 cells, and that design has not been laid out | `make pnr UNIT=eu_seq` |
| eu_ingress (Z = 64) | | | | | | | | | not complete: without the pin rule of `syn/pnr.mk` setup failed by 446.1 ps at WC after clock tree synthesis, because the clock reached the registers 740 to 850 ps after its pin behind the macros; with the rule the pins stand in the openings between the macro blocks (`clk` on the top edge), and placement and clock tree synthesis of that floorplan have not finished | `make pnr UNIT=eu_ingress LAYOUT_Z=64` |
| eu_precheck (Z = 64) | 33,901 | 39.3 % | +488.7 | +6.9 | +757.2 | +11.0 | 0 | 33,971 of 33,971 | pass | `make pnr UNIT=eu_precheck LAYOUT_Z=64` |
| eu_out | | | | | | | | | not run; the ports now leave flops | `make pnr UNIT=eu_out LAYOUT_Z=64` |
| eu_enc | | | | | | | | | not run; `enc_in_tready` now leaves a flop | `make pnr UNIT=eu_enc LAYOUT_Z=64` |
| eu_bf | | | | | | | | | not complete: +97.3 ps setup at WC at global route, and the detailed route was stopped in its third iteration | `make pnr UNIT=eu_bf LAYOUT_Z=32` |
| eu_llr (Z = 128) | 41,979 | 25.7 % | +132.1 | +54.0 | +567.6 | +23.3 | 0 | 44,638 of 44,638 | pass | `make pnr UNIT=eu_llr LAYOUT_Z=128` |
| eu_ms_read | | | | | | | | | not run | `make pnr UNIT=eu_ms_read LAYOUT_Z=16` |
| eu_ms_syn | | | | | | | | | not complete: +266.5 ps setup at WC at global route, and no detailed route has finished | `make pnr UNIT=eu_ms_syn LAYOUT_Z=64` |
| eu_ms_write | | | | | | | | | fail: the present design, with no input-to-output path, misses setup by 150.6 ps at WC after clock tree synthesis and by 133.9 ps at global route on the output `msg_raddr`, formed from flops through 19 cells while the launch clock arrives 320 ps late (second attempt; the first, on the earlier design, failed at -728.5 ps); the detailed route was not run | `SYNTH_MEMORY_MAX_BITS=8704 make pnr UNIT=eu_ms_write LAYOUT_Z=64` |
| eu_ms_unload (whole, Z = 256) | 18,385 | 42.4 % | +148.9 | +58.2 | +561.4 | +5.0 | 0 | 19,821 of 19,821 | pass | `make pnr UNIT=eu_ms_unload` |

## Known Issues

The block is not yet at its first release. The open items are listed below,
one line each with its reason. The verification plan holds the full list
with the figures (section 5, Known Issues).

* Min-sum accuracy misses the target at sigma 0.478 (ratio 2.21), mostly
  because of the iteration limit of 20.
* With the port delays from the reference sink eu_ms_unload, eu_rec_arb,
  eu_patrol, eu_xor, eu_precheck (Z = 64) and eu_llr (Z = 128) have passed
  `make pnr`. The other ten units have not been laid out with these
  constraints.
* eu_ingress at Z = 64 failed setup by 446.1 ps at WC after clock
  tree synthesis with its pins behind the macros. Its pins are now kept off
  those edges, and the timing of that floorplan is not yet known.
* eu_ms_write failed layout at Z = 64 on its present design with the
  earlier port delays, by 133.9 ps of setup at global route on the output
  `msg_raddr`, which is formed from its flops through 19 cells while the
  launch clock arrived 320 ps after the clock pin. With the port delays now
  counted from the reference sink that latency no longer comes out of the
  output budget, and the unit has not been laid out again.
* The gate-level X and data runs of the small build use synthesis
  netlists without delays or bound checkers, and the large build has not
  run at gate level.
* The decode cycle figures of eu_bf in the specification were read off the
  design, so the bench's cycle check holds eu_bf to its present timing only.
* No test checks an eu_ms decode against MS_LIMITS written during it, a
  rebuild against a write of its stripe group or a patrol pass against a
  write of PATROL_PAGES. One-line faults that make
  eu_ms, eu_xor or eu_patrol follow those writes passed their unit benches
  and the small-build tests run on them (verification plan, section 5).
* The scoreboard predicts a read with the settings of its plane delivery,
  where the decoders sample theirs at decode start, so a decoder setting
  written while a read waits for a decoder is predicted wrongly unless both
  settings give that read the same result.
* A rebuilt codeword failing its CRC guard is checked at unit level only,
  because no stimulus at the ports reaches that event.
* The fresh-clone CI runs of commits 8953571 and 7055fb7 passed in 27 min
  39 s and 9 min 35 s, both with no other job, at 12,282 s and 4,375 s of
  CPU, and that of commit 955f508 took 31 min 18 s. The time varies widely
  between runs and machines for reasons not found, so the 30-minute aim can
  be missed.
* Mutant m12 is waived, and m04 is proved equivalent only for a well-formed
  result stream.
* An ended job's eu_ms decode runs up to one more iteration and eu_llr still
  streams an ended codeword, so the idle check allows 750 cycles after the
  last completion.
* The patrol model cannot see at the ports that eu_seq refuses a patrol
  request for a busy die.
* Record cache cases 3 to 5 are swept at the top level, which cannot show the
  exact cycle pair of the model counterexample.
* The flip plans of `upfront_soft` are fixed, not chosen by the model.
* Only smoke, random, rebuild_odd, soft and bf_config_start run on the
  macro-model builds from random initial state in `make test`. Every other
  top-level case runs on them only in `make test-macro-all` outside CI,
  where all 111 runs of commit 826da47 passed.
* A patrol record write leaves its cursor when eu_rec_arb takes it, so a
  host lookup right after PATROL_DONE can still reach eu_rec ahead of the
  last writes of the pass and read the record before them.
* A record port head can wait for a whole flush walk although its own set is
  free (527 cycles against a 530-cycle walk).
* `make test` runs the rebuild and patrol tests on seed 1, with only
  rebuild_odd and patrol_preempt repeated on seed 2, and five of them on the
  small build only. `make test-seeds` runs every top-level test on seeds 2
  to 5, those five on both builds, and has so far run the rebuild, patrol
  and random-traffic tests on seed 2 at least (84 of 85 runs passed) and
  the other 37 tests on seeds 2 to 5, where two tests expected
  corrections that the model does not make and now draw such plans by the
  model.
* `rebuild_odd` fails one check on seed 5 on both builds (outside CI),
  because it expects a clean Retry 1 read of a member whose die-model page
  has errors at that offset. The design and the model agree, and the test
  has not been changed.
* `rebuild_deadline_reuse` failed on the large build with seed 4, because
  it expected its rebuild parents to reach eu_xor in the order it requested
  them, which the seed's data can change. It now requests each parent once
  the one before has a member offered, and that change has run on the large
  build on seeds 1 to 5 and on the small build on seed 1 (`make test`).
* `reset_every_rung` infers the decodes at the reset from delivery times.
* `make formal` proves at reduced sizes. Of its proofs run again at larger
  sizes by `make formal-full` (outside CI), 14 of 22 closed, and the
  completion gate at 256 jobs, `rr_arb` at 64 dies, the slot pools and the
  RAM FIFO at 16 and 32 words timed out at 600 s a run. The seq_sweep and
  out_dup proofs cut the other sources of their units free.
* Only `bf_array` has run at a reduced size (`LAYOUT_Z=32`).
