# Eupheme-LDPC

Eupheme-LDPC is a NAND read-recovery subsystem in SystemVerilog for an
eight-channel enterprise SSD controller. It screens every 4 KiB QC-LDPC
codeword (rate 0.89, Z = 256, 16 x 145 base matrix) with its syndrome and two
CRC-16s while the codeword streams in at 512 bits a cycle, lets clean codewords
bypass decoding, and sends the others through bit-flipping decoding and
re-reads at retry offsets. It keeps up to 256 jobs in flight and runs on one
400 MHz clock. The detect-first method follows "CDF-LDPC: A New Error
Correction Method for SSD to Improve the Read Performance".

```
 req ──> eu_seq <──> eu_rec <──> AXI4 DRAM          enc in ──> eu_enc ──> enc out
           │  ^  \──> desc out (die credits in, slot credits out)
           v  │
 rd in ─> eu_ingress ─> eu_precheck ─(verdict)─> eu_seq, eu_out
           │  slot store ──(clean port)──────────────> eu_out ─> host out
           └─(bulk port)─> eu_bf x4 ─────────────────> eu_out
 APB4 ──> eu_regs ──> every unit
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
  reference model, with double buffering so that the next codeword loads while
  one decodes.
* CRC miscorrection guard on every decoded result before it leaves.
* Job table with per-die descriptor queues, die credits, the Hard and Retry
  rungs of the recovery ladder, deadlines and safe reuse of ended jobs.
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
| `dv/`      | Reference model, top-level environment and tests, unit benches |
| `doc/`     | Functional specification, interface description, design review, verification plan |
| `model/`   | Murphi models of the record cache |
| `syn/`     | Synthesis and timing scripts |
| `scripts/` | Code-table generator |
| `include/` | Register header |

## Use

CI runs `bash .ci/run`, which runs `make lint`, `make test` and `make elab`
(about 16 minutes on an 8-core machine).

| Target      | Runs |
|-------------|------|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | Code-table checks, unit tests and top-level tests; ends with `N passed, M failed` |
| `make elab` | Yosys elaboration of both builds, failing on latches and netlist problems |
| `make model`| Record-cache Murphi models (outside CI, needs the `rumur` package) |
| `make synth UNIT=eu_bf` | ASAP7 synthesis and slow-corner timing of one unit (outside CI) |

The tools are the ones of the machine image: Verilator 5.052, slang, Yosys with
`read_slang`, OpenSTA and the OpenROAD flow scripts with ASAP7. No registry
package is used.

## Measured Results

| Figure | Value | Target | Measured by |
|--------|-------|--------|-------------|
| Clean bypass, worst first host beat after the last input beat (large and small) | 10 cycles | 12 | `make test-top_large_bypass_latency`, `make test-top_small_bypass_latency` |
| Clean bypass, worst last host beat after the last input beat (large and small) | 74 cycles | 80 | `make test-top_large_bypass_latency`, `make test-top_small_bypass_latency` |
| Large build, every codeword in error, 4.34 model iterations on average | 5.34 M codewords/s | 3.5 M | `make test-top_large_throughput` |
| Small build, every codeword in error, 4.15 model iterations on average | 1.40 M codewords/s | 1 M | `make test-top_small_throughput` |
| eu_bf cycles a codeword at 4.88 model iterations | 352.7 | 400 (small), 457 (large) | `make test-bf_array_single` |
| Large build simulation speed, 16,146 cycles on a shared 8-core machine | 785 cycles/s | | `make test-top_large_throughput` |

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

| Unit | Cells | Macros | Worst slack | Worst path | Input-to-output paths |
|------|-------|--------|-------------|------------|-----------------------|
| eu_bf | 349,605 | 32 fakeregfile_128x64 | +598.4 ps | `rd_rvalid` to the write enable of a buffer macro, 3 cells | none |
| eu_precheck | 224,110 | none | -459.6 ps | `beat.beat[0]` to `u_zero_count.out[7]`, 40 cells | none |
| eu_ingress | 199,039 | 2,016 fakeram7_64x25 | -17,647.1 ps | `clean_rd.slot[0]` to `bank_q[0]` of hard bank 0, 51 cells | `clean_rd.slot` to `bulk_rd.gnt` (40 cells) and to `clean_rd.gnt` (38 cells) |
| eu_out | 70,836 | 28 fakeregfile_128x64 | -545.4 ps | `gate_clr.job[7]` to `dup_backlog[2]`, 49 cells | `dec.hdr` and `dec.valid` to `status_req.ready` (4 cells), `dec.ok` to `dec.ready` (3 cells) |
| eu_ms | not finished | 128 fakeregfile_128x64 and 90 fakeregfile_32x46 in the elaborated netlist | not measured | not measured | not measured |
| eu_llr | 72,051 | none | +500.8 ps | `llr[0].ready` to `u_code_fifo.mem[0]`, 14 cells | `llr[0].idle` and `llr[1].idle` to `dispatch.ready` (4 cells) |
| eu_regs | 10,096 | none | +342.0 ps | `paddr[3]` to `u_apb.mapped_q`, 15 cells | `psel`, `penable` and `pwrite` to `prdata` (3 to 4 cells), `psel` and `penable` to `pready` and `pslverr` (1 cell) |

eu_precheck was synthesized before the unused row terms were dropped from
`eu_syn_fold`, so its figure is high by about the difference between its fold
(109,714 cells) and the fold of the eu_bf run (36,894 cells). The eu_enc
and eu_seq runs stop at the flow's memory check, because a FIFO in each is a
flop array over 4,096 bits outside the RAM wrappers (`u_stage` of eu_enc,
8 x 529 bits, and `u_status_q` of eu_seq, 256 x 19 bits). The eu_rec run stops
in synthesis, because the output `rsp_err` of `u_wait` is driven by an
undefined constant.

The input-to-output path of eu_llr fails its group by 659.3 ps, because the
idle flag of a decoder starts a stream, which pops the dispatch FIFO, and
`eu_fifo` takes a push into a full FIFO in the cycle it is popped. Its
register-bounded paths meet, and the code FIFO (2 x 1,536 bits) is kept in
flops below the macro limit.

The eu_ms run was stopped after 24 minutes, still in the coarse check pass of
Yosys, so the unit has no cell count or timing of its own. The RAM wrappers
place its 763,904 RAM bits in the macros listed above. The run would also
stop at the flow's memory check, because the hold registers of `eu_ms_write`
(`hold`, 2 x 4,352 bits) are a flop array over 4,096 bits outside the
wrappers. The engines were therefore synthesized on their own. Their RAM and
engine-to-engine signals are unit ports in these runs and get the 1500 ps
boundary budget, which is tighter than a register or a macro pin in context.

The table below gives the engine runs of eu_ms.

| Engine | Measured by | Cells | Worst slack | Worst path | Input-to-output paths |
|--------|-------------|-------|-------------|------------|-----------------------|
| eu_ms_read | `make synth UNIT=eu_ms_read` | 130,349 | +46.4 ps | `sign_raddr[0]` (the schedule index) through the schedule table, the scoreboard and the issue decision to `sign_re`, 25 cells | `offset` to `token_state` (13 cells) and to `state_wdata` (12 cells) |
| eu_ms_syn | `make synth UNIT=eu_ms_syn` | 170,130 | +252.7 ps | `load_beat[5]` to a register of the `u_contrib` rotator, 20 cells | none |

Every register-bounded path of the two engines meets, including the read
issue and the single-stage syndrome rotators, so no register stage was added.
The `offset` paths of eu_ms_read fail their group by up to 1,183.7 ps, but
`offset` is a register of eu_ms, so they are register-bounded in context.
The eu_ms_write run (`make synth UNIT=eu_ms_write` with
`SYNTH_MEMORY_MAX_BITS=8704` in the environment, so that `hold` passes the
memory check) was stopped after 13 minutes in the same check pass. The write
engine, including its first stage from the message RAM output through the
8-bit add, is therefore not timed.

## Known Issues

The soft rung (`eu_llr`, `eu_ms`), die-parity rebuild (`eu_xor`) and patrol
(`eu_patrol`) are not built. A job that fails its last retry therefore
completes as uncorrectable. A job whose descriptor is held on `desc_*` by a
stalled channel gets its deadline completion late, so the tests
`top_*_deadline_blocked` and `top_*_table_full` fail and are listed. The full
list is in the verification plan (`doc/verification.rst`, section 5).
