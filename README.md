# Eupheme-LDPC

Eupheme-LDPC is a NAND read-recovery subsystem in SystemVerilog for an
eight-channel enterprise SSD controller. It screens every 4 KiB QC-LDPC
codeword (rate 0.89, Z = 256, 16 x 145 base matrix) with its syndrome and two
CRC-16s while the codeword streams in at 512 bits a cycle, lets clean codewords
bypass decoding, and sends the others through bit-flipping decoding, re-reads
at retry offsets, soft sensing with layered min-sum decoding, and die-parity
rebuild from the other members of a stripe. Patrol reads check fully
programmed blocks on idle dies and keep a count of pages with errors for each
block. It keeps up to 256 jobs in flight and runs on one 400 MHz clock. The detect-first method follows "CDF-LDPC: A New Error
Correction Method for SSD to Improve the Read Performance".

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
  reference model, with two buffers each so that the next codeword loads while
  one decodes. The load into a buffer follows its unload word by word, so the
  next codeword is loading while the last result is still leaving.
* Soft reads with two extra sensings, combined into 3-bit codes and mapped to
  5-bit LLRs through 64 programmable tables chosen by page type and block
  record.
* Two layered min-sum decoders (one in the small build) with 256 lanes, one
  circulant a cycle, 6-bit check messages and 8-bit posteriors, bit-exact to
  the reference model. The check node takes a log-sum of table weights in
  half-bit steps with the two least inputs found as in min-sum and a register
  offset, and the posterior is rebuilt from the 8-bit extrinsic value. A
  pending-write scoreboard over all 145 columns forwards a posterior from the
  write pipeline or stalls, and early stop is exact.
* CRC miscorrection guard on every decoded result before it leaves.
* Job table with per-die descriptor queues, die credits, the Hard, Retry,
  Soft and Rebuild rungs of the recovery ladder, the up-front soft read of
  blocks over the break-even threshold, deadlines and safe reuse of ended
  jobs.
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

The two shipped builds are `eu_top_large` (eight channels) and `eu_top_small`
(four channels), which differ only in parameters.

## Layout

| Folder     | Contents |
|------------|----------|
| `rtl/`     | Design, one folder a unit, with `.f` file lists (`rtl/eu_large.f`, `rtl/eu_small.f`, `rtl/eu_checkers.f`) |
| `dv/`      | Reference model, top-level environment and tests, unit and gate-level benches |
| `doc/`     | Functional specification, interface description, design review, verification plan |
| `model/`   | Murphi models of the record cache |
| `syn/`     | Synthesis, layout and timing scripts |
| `scripts/` | Code-table generator |
| `include/` | Register header |

## Use

CI runs `bash .ci/run`, which runs `make test` with `make lint`, `make elab`,
`make formal` and `make mutants` beside it, then `make coverage` on the data
of the `make test` runs. The benches compile through ccache with the cache in
`build/ccache`, so the mutant copies reuse the objects of `make test`, and the
run prints the wall time of each part and the 15 slowest tests. The last run
of `bash .ci/run` in a fresh clone with an empty HOME and CI=true on the 8-core
build machine took 54 min 31 s, against the aim of 30 minutes: `make test`
took 45 min 48 s and the mutants ended last. Lint, elaboration, the 32 formal
runs and the mutants (28 killed, 1 proved equivalent, 1 waived) passed in it.
Its test results were lost to a second make started in the same folder near
its end, and the 91 tests whose results were lost were run again from the
same binaries and passed, so all 144 tests passed and `make coverage` then
passed on the combined data. A layout shared the machine for the first
5 minutes of the run.

| Target      | Runs |
|-------------|------|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | Code-table checks, unit tests and top-level tests, including the macro-model builds from random initial state; ends with `N passed, M failed` |
| `make coverage` | Line, branch and cover-point coverage of the RTL merged over the `make test` runs; fails below 90 % of the lines or branches or on an unreached cover point that is not a listed gap (`dv/coverage/known_gaps.txt`) |
| `make elab` | Yosys elaboration of both builds, failing on latches and netlist problems |
| `make mutants` | 30 one-line RTL faults, each in a copy of the tree against its test; fails on a survivor that is neither proved equivalent nor waived |
| `make formal` | SymbiYosys proofs at reduced sizes, each with a cover run |
| `make model`| Record-cache Murphi models (outside CI, needs the `rumur` package) |
| `make accuracy` | Min-sum accuracy against a floating-point sum-product decoder, 2,000 codewords at each of two points (outside CI, NumPy) |
| `make synth UNIT=eu_bf` | ASAP7 synthesis and slow-corner timing of one unit (outside CI) |
| `make synth UNIT=eu_top_large` | Slow-corner timing of a build's top assembled from unit netlists, `UNIT=eu_top_small` for the small build and no UNIT for both (outside CI) |
| `make timing UNIT=eu_ms` | Buffered register-to-register timing of the netlist of `make synth` (outside CI) |
| `make pnr UNIT=eu_patrol` | ASAP7 layout of one unit with a pass or fail summary (outside CI); `LAYOUT_Z=<z>` lays a lane unit out at a reduced circulant size |
| `make gate UNIT=eu_patrol` | Routed netlist of one unit in Icarus from unknown state, and against its unit bench where one is set up (outside CI) |
| `make gate UNIT=eu_top_small` | Small build assembled from the netlists of `make synth UNIT=eu_top_small` under the `gate_ladder` test of the class testbench in Verilator, and from unknown state in Icarus (outside CI) |
| `make lint-unit UNIT=eu_bf LAYOUT_Z=32` | Verilator, slang and Yosys elaboration of one unit, at a reduced circulant size when `LAYOUT_Z` is given |
| `make accuracy-screen` | Screening of the min-sum rule in the NumPy port on the screening seed (outside CI) |

The tools are the ones of the machine image: Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys, eqy, OpenSTA and the OpenROAD flow scripts with ASAP7. The accuracy
scripts use NumPy (Debian package `python3-numpy`), and the benches ccache (Debian package
`ccache`), both installed by `.ci/run`.

## Measured Results

| Figure | Value | Target | Measured by |
|--------|-------|--------|-------------|
| Clean bypass, worst first host beat after the last input beat, 32 jobs in recovery (large and small) | 11 cycles | 12 | `make test-top_large_bypass_latency`, `make test-top_small_bypass_latency` |
| Clean bypass, worst last host beat after the last input beat, 32 jobs in recovery (large and small) | 75 cycles | 80 | `make test-top_large_bypass_latency`, `make test-top_small_bypass_latency` |
| Large build, every codeword in error, 4.34 model iterations on average | 5.368 M codewords/s | 3.5 M | `make test-top_large_throughput` |
| Small build, every codeword in error, 4.15 model iterations on average | 1.395 M codewords/s | 1 M | `make test-top_small_throughput` |
| Large build, every codeword in error, half at one and half at nine model iterations (5.00 on average) | 4.274 M codewords/s | 3.5 M | `make test-top_large_throughput_bimodal` |
| Small build, every codeword in error, half at one and half at nine model iterations (5.00 on average) | 1.113 M codewords/s | 1 M | `make test-top_small_throughput_bimodal` |
| eu_bf cycles a codeword at 4.56 model iterations | 324.6 | 400 (small), 457 (large) | `make test-bf_array_single` |
| eu_bf cycles a codeword, 30 codewords at 1 model iteration and 30 at 9 (iteration limit 9, every one a failure), two of each in turn | 382.6 | 400 (small), 457 (large) | `make test-bf_array_single` |
| Large build simulation speed, 16,146 cycles on a shared 8-core machine | 785 cycles/s | | `make test-top_large_throughput` |
| eu_ms cycles a codeword at 5 and at 20 model iterations, one codeword at a time | 3,043 and 11,242 | | `make test-ms_unit` |
| Host reads of blocks over the break-even threshold, 4 us a sensing (large and small) | 1.83 M codewords/s | 1.8 M (input bound) | `make test-top_large_soft_rate`, `make test-top_small_soft_rate` |
| Deadline bound, random traffic through every rung with patrol running and the host at 90 % acceptance, DEADLINE_GUARD 20 us, worst margin before the deadline (large, small) | 21.91 us, 18.82 us | 0 or more | `make test-top_large_deadline_bound`, `make test-top_small_deadline_bound` |
| Deadline bound, worst wait of a host read behind patrol sensings (large and small) | 1 sensing | at most 1 | `make test-top_large_deadline_bound`, `make test-top_small_deadline_bound` |
| Min-sum frame error rate against floating sum-product, sigma 0.476 and 0.478, 2,000 codewords each on seeds 101 and 102 that no screening saw, log-sum check node (reference model, bit-exact to eu_ms in `make test-ms_unit`), table 15/4, offset 0 | 0.0455 against 0.0150, 0.1350 against 0.0660 (ratios 3.03 and 2.05) | at most 2 x | `make accuracy` |
| RTL line and branch coverage merged over every `make test` run of both builds, after the listed exclusions | 94.9 % of lines (2,102 of 2,214), 97.9 % of branches (1,328 of 1,356) | 90 % each | `make coverage` |

### Synthesis

Each unit of the large build is synthesized out of context by the OpenROAD
flow scripts' Yosys (slang front end, ABC area script, hierarchy kept above
the platform's keep size) and timed by OpenSTA with the ASAP7 slow-corner
libraries at 2500 ps, before placement. `make synth UNIT=eu_bf` runs one unit
and leaves the netlist, the cell statistics and `sta.log` in
`build/syn/<unit>`. The constraints in `syn/constraint.sdc` give the logic
between a port and a register 40 % of the cycle on each side of a unit-to-unit
link (input and output delays of 1500 ps), so a link meets at the top when
both units meet here and 20 % is left for the wire. Paths from a unit input
straight to a unit output are timed in their own group, because they chain
across units at the top, and `sta.log` lists them one line a port pair. The
reset is not timed, because it is buffered only after placement.

The table below gives the cells after synthesis, the macros and the worst
setup slack of the register-bounded paths, each from one run of
`make synth UNIT=<unit>`.

| Unit | Cells | Macros | Worst slack | Worst path | Input-to-output paths | Measured by |
|------|-------|--------|-------------|------------|-----------------------|-------------|
| eu_bf | 349,605 | 32 fakeregfile_128x64 | +598.4 ps | `rd_rvalid` to the write enable of a buffer macro, 3 cells | none | `make synth UNIT=eu_bf` |
| eu_precheck | 149,575 | none | +441.4 ps | `beat.data[53]` to `u_crc.stage_beat_contrib[12]`, 13 cells | none | `make synth UNIT=eu_precheck` |
| eu_ingress | 115,964 | 56 fakeram7_256x256 | +370.9 ps | `new_plane[0]` to the `rd_tready` output, 12 cells | none | `make synth UNIT=eu_ingress` |
| eu_enc | 187,272 | 12 fakeregfile_32x46 | +14.9 ps | `enc_in_tvalid` to `u_stage.g_ram.u_ram/wr_ptr[1]`, 13 cells | none | `make synth UNIT=eu_enc` |
| eu_out | 81,949 | 28 fakeregfile_128x64 | +127.9 ps | `gate_clr.valid` to `mem[15][10]` of the clean queue, 23 cells | none | `make synth UNIT=eu_out` |
| eu_rec | 51,389 | 16 fakeregfile_128x64 | +201.5 ps | `u_mshr/state[5]` to the `stat` output (MSHRs in use), 17 cells | none | `make synth UNIT=eu_rec` |
| eu_seq | 116,176 | 14 fakeregfile_128x64 | +8.3 ps | `patrol.req_valid` to the job table macro through `u_arb`, 20 cells | none | `make synth UNIT=eu_seq` |
| eu_regs | 42,757 | none | +308.0 ps | `paddr[3]` to `u_cfg/patrol_cap[6]`, 17 cells | none | `make synth UNIT=eu_regs` |
| eu_ms | 1,172,153 | 136 fakeregfile_128x64 and 153 fakeregfile_32x46 | +110.8 ps | `u_read/s4` term column bit 6 (1,282 loads, unbuffered) to `acc` of lane 9, 14 cells | none | `make synth UNIT=eu_ms` |
| eu_xor | 34,759 | 20 fakeregfile_128x64 | +123.4 ps | `stripes[734]` to a register of the request queue, 31 cells | none | `make synth UNIT=eu_xor` |
| eu_llr | 72,048 | none | +510.1 ps | `llr[0].ready` to `u_code_fifo.mem[0][1455]`, 14 cells | none | `make synth UNIT=eu_llr` |
| eu_patrol | 11,232 | none | +300.5 ps | `seq.die_idle[10]` to a die claim flop, 22 cells | `seq.die_idle` to `seq.req_valid` (11 cells), `cfg` to `seq.req_valid` (3 cells), from the design before the patrol request was held (see Place and Route for the current one) | `make synth UNIT=eu_patrol` |
| eu_rec_arb | 1,889 | none | +708.1 ps | `server.req_ready` to the skid register of client slice 1, 8 cells | none | `make synth UNIT=eu_rec_arb` |

The RAM wrappers tile an array over 4,096 bits with the macro kind of least
placed area, counted as the LEF footprint with the 2 um placement halo. Kinds
within 10 % of that least area are taken as equal, and the one with the
fewest macros is used. A hard slot-store bank of eu_ingress (1,216 x 512 bits)
is therefore 10 fakeram7_256x256 macros and a soft bank is 4. A FIFO over
4,096 bits is held in an `eu_ram_1r1w` behind a two-entry output register
(`eu_fifo_ram`), with the handshake, count and first-word fall-through of the
flop form. This applies to `u_stage` of eu_enc (8 x 529 bits) and
`u_status_q` of eu_seq (256 x 19 bits).

The beat of eu_precheck is registered before the syndrome rotation and the
zero count, because it arrives late in the cycle. The clear input of the
eu_out completion gate meets each claim in an equality compare instead of
the completed-bit lookup, for the same reason. Neither change adds a cycle.
eu_out takes each decoder header into a register before it looks at the
notice room and the free sections, so `dec.ready` and `status_req.ready`
depend on registers only. The first data beat of a decoded result waits one
cycle more, and the clean path is unchanged. The APB response of eu_regs
(PREADY, PSLVERR and PRDATA) is driven from flops loaded in the setup phase, which APB always follows with the access phase, so it has no
input-to-output path and still completes every access in two cycles.

eu_seq registers its configuration and the default deadline on entry, so a
register write takes effect two cycles later. The source that takes the next
job table slot among host, member and patrol requests, completion notices and
rebuild events is chosen from registered wait and turn flags instead of the
other ports' valids, so none of these readies depends on an input. A new
request source, a rebuild event and a notice that meets an admission turn
wait one cycle more.

The event pulses of eu_xor leave a cycle after the step they count, and the
ready of its member-section input is low only while a slot beat that came back
beside a member beat is held. A first run without these changes had three
input-to-output paths (`bulk_rd.rvalid` to `member_beat.ready`, and
`member.req_ready` and `stripes` to `evt`).

eu_llr raises `dispatch.ready` only while its code FIFO has room, so it has no
input-to-output path. eu_ingress registers the read stream before the job
lookup and the slot frees before the pools, so slot credits, arrival results
and events leave one cycle later. Each read port takes its requests into a
two-entry skid slice whose registered ready is the grant, and the read is
issued from the slice. eu_bulk_share slices each bulk client and registers the
returned data, and eu_out, eu_bf, eu_llr and eu_xor take read data in request
order (functional specification, section 4.1). This adds one cycle on the
clean path, and the first clean beat leaves at cycle 11 of 12. The record ports of eu_rec and
the client ports of eu_rec_arb end in a pair of two-entry skid slices
(`eu_slice_pair`) with ready from a flop. The pair keeps the handshake order
of the two ports, port 0 first in a shared cycle, so the slices do not reorder
operations on one set (record cache case 5). eu_rec_arb loads the older slice
head into a request register and registers the responses, which arrive one
cycle later. The context pulse of eu_seq goes out in the first cycle of a
descriptor offer instead of at its handshake, so it no longer depends on
`desc_ready`. An earlier eu_rec run (47,334 cells) missed by 160.2 ps on the
acceptance decision, which drove the tag and record array addresses of all
16 macros through an unbuffered 17-load net. The arrays are now read from
the set in the P1 register, which adds a pipeline stage, and the set hold
follows the new stages (functional specification, section 9.1), so a hit is
answered one cycle later. A first run of that pipeline missed by 2.1 ps from
the MSHR states through the fill pick and its set compare to `req_ready`. A
pending fill now holds the ports whether or not its set is free, which takes
the set compare off that path, and the run in the table is of that design.

eu_ms reads its schedule table two entries ahead and looks up the
scoreboard one cycle before the issue, so the issue decision depends on
registers only. Each enable and address of the posterior, message sign and
check state memories comes from a register of its own that reaches at most 32
macros, the check state is split into five lane groups for this, and the load
beats are registered before they are written. A read reaches its macros one
cycle after the issue, and a read of a column whose new posterior is still in
the write engine takes it from there (specification section 7.4).

Before these changes the same run missed by 1,877.7 ps (510,092 cells) on a
91-load net from the issue decision to the macro pins. The check-node
datapath of the read stages is a lane module, eu_ms_check, placed 256 times.
The flow keeps each instance and maps it in an ABC run of its own, because a
run of `make synth UNIT=eu_ms` with the 256 lanes written as loops in
eu_ms_read needed about 10.6 GB in Yosys and as much again in ABC, and was
stopped out of memory every time. The run in the table took 33 min at a peak
of 5.0 GB. The engines were also
synthesized on their own. Their RAM and engine-to-engine signals are unit
ports in these runs and get the 1500 ps boundary budget, which is tighter
than a register or a macro pin in context.

The table below gives the engine runs of eu_ms.

| Engine | Measured by | Cells | Worst slack | Worst path | Input-to-output paths |
|--------|-------------|-------|-------------|------------|-----------------------|
| eu_ms_read, before the registered issue | `make synth UNIT=eu_ms_read` | 130,349 | +46.4 ps | `sign_raddr[0]` (the schedule index) through the schedule table, the scoreboard and the issue decision to `sign_re`, 25 cells | `offset` to `token_state` (13 cells) and to `state_wdata` (12 cells) |
| eu_ms_read, registered issue, before the log-sum check node | `make synth UNIT=eu_ms_read` | not recorded | +442.2 ps | `acc` to `token_state`, 13 cells | not recorded |
| eu_ms_check, one check-node lane, log-sum check node | `make synth UNIT=eu_ms_check` | 2,455 | +92.7 ps | `sums` to `hold[5]` (stage 6), 27 cells, and +1,600.4 ps register to register (`var4` to `acc`, 24 cells) | `offset` to `hold` (8 cells) |
| eu_ms_syn | `make synth UNIT=eu_ms_syn` | 170,130 | +252.7 ps | `load_beat[5]` to a register of the `u_contrib` rotator, 20 cells | none |
| eu_ms_write | `SYNTH_MEMORY_MAX_BITS=8704 make synth UNIT=eu_ms_write` | 136,044 | +227.4 ps | `slot[0]` to `msg_raddr[5]`, 18 cells | 4 engine-to-engine pairs (`release_iter` and `token` to `layer_done` and `msg_re`) |

Every register-bounded path of the three engines meets. The `offset` paths of
eu_ms_read fail their group by up to 1,183.7 ps, but `offset` is a register of
eu_ms, so they are register-bounded in context. `SYNTH_MEMORY_MAX_BITS` lets
the two hold registers of eu_ms_write (2 x 4,352 bits) pass the flow's memory
check in the engine run.

`make timing UNIT=<unit>` takes the netlist of `make synth UNIT=<unit>` (or
the file given as `NETLIST=`) into OpenROAD on an unplaced floorplan at 40 %
utilization and runs `repair_design -pre_placement -buffer_gain 4`, which
builds a buffer tree on every high-fanout net and then fixes the library's
slew and load limits. It times the register-to-register paths at the slow
corner at 2500 ps, with macro pins counted as register pins, and prints the
worst slack, the failing endpoints with their total negative slack and the
20 worst endpoints one line each. The log is left in
`build/timing/<unit>/timing.log`. The repair sees pin loads and no wires, so
the figure holds the logic and fanout delay only and leaves out the wire
delay that placement adds. The target fails when OpenROAD fails or a figure
cannot be read, and it does not fail on a negative slack.

On the eu_ms netlist of the table above the repair inserts 116,902 buffers
(1,172,153 to 1,289,055 cells), and every register-to-register path meets.
The worst, at +1,364.3 ps, runs from `u_write/w1[46]` to `u_write/p2[1681]`,
32 cells, measured by `make timing UNIT=eu_ms` (9 min 43 s, 6.0 GB). The
design before the log-sum check node met at +1,593.4 ps in the same run. On the earlier
netlist that missed by 1,877.7 ps, the repair inserted 49,422 buffers and the
worst path met at +1,347.3 ps, from `u_read/sign_raddr[1]` to the read enable
of a sign macro (4 min 19 s and 2.7 GB).

### Reduced Circulant Size

Z is the one size constant of the code. The beat width (2Z), the lane counts,
the metadata width (Z - 32 bits of column 128) and every width derived from
them follow it, while the 145 columns, the 73 beats a codeword, the 65-beat
host format and the pipeline stages stay. The define `EU_LAYOUT_Z`, set by the
make variable `LAYOUT_Z`, picks a reduced Z and the layout code table that
`scripts/gen_code.py --z` makes for it from the same base matrix, with its
shifts taken modulo Z and the dual-diagonal kept. Girth is not kept at a
reduced size, so these tables serve layout and gate-level runs only and give
no accuracy figure (`make accuracy` refuses a layout build). The codeword
format fits a column down to Z = 64, so the units that place or check its
fields stop there. `make lint-unit UNIT=<unit> LAYOUT_Z=<z>` runs Verilator,
slang and the Yosys elaboration on one unit at a reduced size.

The table below gives the cells after synthesis of each lane unit at the
largest size measured that fits the 60,000 cells of one layout run, from one
run of `make synth UNIT=<unit> LAYOUT_Z=<z>` each. Only eu_bf is shown to be
at its largest size by a measured miss one size up (87,761 cells at Z = 64).
eu_ms does not fit whole even at Z = 8 (84,188 cells), so it is laid out by
its engines.

| Unit or engine | Z | Cells | Macros | Worst slack | Measured by |
|----------------|---|-------|--------|-------------|-------------|
| eu_ingress | 64 | 51,058 | 104 fakeram7_128x64 | +398.4 ps | `make synth UNIT=eu_ingress LAYOUT_Z=64` |
| eu_precheck | 64 | 34,628 | none | +553.6 ps | `make synth UNIT=eu_precheck LAYOUT_Z=64` |
| eu_out | 64 | 40,201 | 10 fakeregfile_128x64 | +128.8 ps | `make synth UNIT=eu_out LAYOUT_Z=64` |
| eu_enc | 64 | 49,556 | none | +411.8 ps | `make synth UNIT=eu_enc LAYOUT_Z=64` |
| eu_bf | 32 | 42,971 | 4 fakeregfile_128x64 | +640.2 ps | `make synth UNIT=eu_bf LAYOUT_Z=32` |
| eu_llr | 128 | 39,678 | none | +526.7 ps | `make synth UNIT=eu_llr LAYOUT_Z=128` |
| eu_ms_read with its check-node lanes | 16 | 53,790 | none | -23.1 ps | `make synth UNIT=eu_ms_read LAYOUT_Z=16` |
| eu_ms_syn | 64 | 40,045 | none | +404.0 ps | `make synth UNIT=eu_ms_syn LAYOUT_Z=64` |
| eu_ms_write | 64 | 45,812 | none | +154.8 ps | `SYNTH_MEMORY_MAX_BITS=8704 make synth UNIT=eu_ms_write LAYOUT_Z=64` |
| eu_ms_unload | 64 | 4,632 | 2 fakeregfile_128x64 | +561.4 ps | `make synth UNIT=eu_ms_unload LAYOUT_Z=64` |

The eu_ms_read run misses by 23.1 ps from the sums of a check-node lane to
the `token_state` output, an engine port that gets the 1500 ps boundary
budget in an engine run, so it is listed as a miss. None of these units has been
laid out at its reduced size yet.

### Assembled Top

A flat synthesis of either build does not fit the 24 GB build machine, so each
build is timed from out-of-context unit netlists. `make synth
UNIT=eu_top_large` (or `UNIT=eu_top_small`, or no UNIT for both) synthesizes
every unit that eu_top places once for every parameter set the build gives it,
eu_bf once on its own, and the glue of the build with every unit as a black
box. OpenSTA then links the build's own netlists and times the top at the slow
corner at 2500 ps, with the 1500 ps input and output delays of
`syn/constraint.sdc` on the top ports. A unit netlist is kept in
`build/syn/units` and reused while its sources, parameters and settings are
unchanged. The settings are `syn/config.mk`, `syn/constraint.sdc`, the
synthesis hooks `syn/rom.tcl` and `syn/boxes.tcl`, `syn/unit.sh`,
`syn/flow.sh` and the Yosys and flow versions. A netlist made elsewhere can be
taken with `EU_NETLIST_<unit>=<file>` once its sources are found equal to the
tree's. A netlist of a unit folder of this flow is matched by the parameters,
black boxes and source digests in the `stamp.json` beside it, and a netlist of
`make synth UNIT=<unit>` (only for a unit without parameters) by the sources
of the tree it was built in. The run fails on a missing netlist, an unresolved
cell, a unit pin that does not match its netlist, a module defined twice, an
unconstrained endpoint or a timing report that cannot be read. A netlist that
does not link is not timed. Otherwise the run writes
`build/syn/top_<build>/summary.txt`, which lists the failed checks first, with
the worst register-to-register paths, the worst paths between units, the worst
path of every unit link and one line a top port bus. The reset is not timed,
so the `load_open` register of eu_ms, which only the reset drives, is listed
as untimed. No placement or wire is modelled, and no optimization crosses a
unit boundary.

The figures below were measured with the earlier form of the flow script,
which did the module renaming and the netlist checks in Python. The present
script has run its plan, its link and its checks on real unit netlists with
five port-only stand-ins, and each failure above on a deliberate case in a
copy (the unconstrained endpoint on a small hand-written netlist only), but
it has not yet timed a whole build, so its figures have not been compared
with the table.

The table below gives the figures of one run of `make synth
SYNTH_SKIP=eu_ms EU_NETLIST_eu_ms=<file>`, with the eu_ms netlist of `make
synth UNIT=eu_ms` of the same sources (29 min for both builds, 13.9 GB peak
in the timing of the large build).

| Build | Worst slack | Worst register-to-register | Worst between units | Failing endpoints | Measured by |
|-------|-------------|----------------------------|---------------------|-------------------|-------------|
| eu_top_large | +28.8 ps, `req_valid` port to a job table macro of eu_seq | +110.8 ps, inside eu_ms | +1,230.9 ps, eu_bf_array result FIFO to the result CRC of eu_out | 0 | `make synth UNIT=eu_top_large` |
| eu_top_small | +110.8 ps, inside eu_ms | +110.8 ps, inside eu_ms | +1,412.0 ps, eu_xor result FIFO to the result CRC of eu_out | 0 | `make synth UNIT=eu_top_small` |

Every top port with a timed path meets, the worst being `req_valid`
(+28.8 ps) and `enc_in_tvalid` (+134.4 ps), which reach a macro enable within
the 1000 ps left after the input delay. The AXI burst, length and size fields,
`bready`, `rready`, `wlast`, `rlast` and `pprot` have no timed path, because
those outputs are driven by constants and those inputs reach no register.

### Place and Route

`make pnr UNIT=<unit>` runs the stock OpenROAD flow scripts on one unit with
the configuration (`syn/config.mk`) and constraints (`syn/constraint.sdc`) of
`make synth`, through floorplan, placement, clock tree synthesis, global and
detailed routing and the final report. The layout settings are in
`syn/pnr.mk`, each with its reason. The run leaves the routed design and
`summary.txt` in `build/pnr/<unit>`. Timing is read from the RCX parasitics of
the routed design at the slow (WC) and fast (BC) corners. The summary fails
when a figure cannot be read from the reports or when a net is unrouted, the
router reports a DRC violation, any setup or hold slack is negative, a port
has no delay or the clock is not the 2500 ps of the constraints. In layout the
reset takes the 1500 ps input delay of a data input, because the flow buffers
it (`EU_RESET_TIMED`), and synthesis still leaves it untimed. A run that was
stopped is taken up at its first unfinished step with
`EU_PNR_RESUME=1 make pnr UNIT=<unit>`.

The block is far past 40,000 cells, so layout goes unit by unit. One run on
the 24 GB build machine reaches about 60,000 cells after synthesis, so eu_rec,
eu_regs and eu_xor are laid out whole at the large build's size, eu_seq at the
small build's 64 jobs, and the lane units at the reduced sizes of the
Reduced Circulant Size table, eu_ms by its engines. Only eu_patrol and
eu_rec_arb have passed so far. One run of `make pnr UNIT=eu_xor` passed
synthesis, floorplan, placement, clock tree synthesis and global routing,
where the repair after global routing left the setup WNS at +0.05 ps at WC
with 995 buffers added at 43 % utilization. Its detailed routing was then
stopped out of memory at 15.6 GB, 70 % through its first iteration, while
top-level bench builds shared the machine, so eu_xor has no result row. The
other units have not been started.

The table below gives the result of each `make pnr UNIT=<unit>` run. Slacks
are in ps and cells are counted after layout, without fill and tap cells.

| Unit | Cells | Utilization | Setup WNS WC | Hold WNS WC | Setup WNS BC | Hold WNS BC | DRC | Routed nets | Summary | Measured by |
|------|-------|-------------|--------------|-------------|--------------|-------------|-----|-------------|---------|-------------|
| eu_rec_arb | 2,125 | 33 % | +530.2 | +96.3 | +790.5 | +47.4 | 0 | 2,285 of 2,285 | pass | `make pnr UNIT=eu_rec_arb` |
| eu_patrol | 11,800 | 42.8 % | +215.4 | +100.3 | +658.9 | +49.8 | 0 | 13,274 of 13,274 | pass | `make pnr UNIT=eu_patrol` |

eu_rec_arb takes its client requests into slices and registers the request
to the server and the responses, so it has no input-to-output path, and its
layout passes at both corners with its reset paths meeting at +975.4 ps
setup at WC. `make gate UNIT=eu_rec_arb` runs that routed netlist from
unknown state under random traffic of both clients and the server port
(2,366 checks passed). eu_patrol holds a request
until it is taken, and eu_seq refuses one for a busy die at the handshake
(functional specification, section 10.1.1), so no input reaches an output of
eu_patrol and its layout passes at both corners, with its reset paths
meeting at +631.3 ps setup at WC. `make gate UNIT=eu_patrol` runs that
routed netlist from unknown state through an empty pass and a pass over
three blocks with refused requests.

The core of eu_rec_arb is set to 30 % utilization, because its 338 ports do
not fit around a 40 % core.

## Known Issues

The block is not yet at its first release. The min-sum accuracy target is
missed at both points on the seeds that no screening saw (ratios 3.03 at sigma
0.476 and 2.05 at 0.478 against the allowed 2, `make accuracy`), and the
iteration limit of 20 sets most of the gap. Only eu_patrol and eu_rec_arb
have passed `make pnr`, and the lane units have a chosen reduced size but no
layout. No synthesized netlist has run a top-level test or the reset-from-X
check, although `make gate UNIT=eu_top_small` is in place. The timing of the
assembled top models no placement and no wire, and the cut flow script has
not yet timed a whole build. The cover point of a reset with jobs in every
rung is a listed gap of `make coverage`. A one-cycle delay inside eu_bf
between a returned read beat and its decode passes the unit bench. No
top-level stimulus makes a rebuilt codeword fail its CRC guard, so the
REBUILD_GUARD event is checked at unit level only. The bimodal case of `make
test-bf_array_single` has no successful nine-iteration decode, which only the
top-level bimodal throughput tests exercise. The bf_array bench fails at
`LAYOUT_Z=32`, probably because the bench's syndrome-weight bounds do not fit
the narrower weight field. The last fresh-clone CI run took 54 min 31 s against
the aim of 30 minutes. Mutant m12 is waived, and m04 is proved equivalent only
for a well-formed result stream. The full list is in the verification plan
(`doc/verification.rst`, section 5).
