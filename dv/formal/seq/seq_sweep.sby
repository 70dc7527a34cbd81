[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -G NUM_JOBS=4 -G NUM_DIES=2 -G NUM_ACC=1 --top eu_seq_sweep_formal eu_pkg.sv eu_seq_pkg.sv eu_arrival_if.sv eu_ctx_if.sv eu_dispatch_if.sv eu_gate_clr_if.sv eu_ms_dispatch_if.sv eu_note_if.sv eu_rec_if.sv eu_slot_rel_if.sv eu_status_req_if.sv eu_verdict_if.sv eu_rebuild_if.sv eu_member_if.sv eu_patrol_if.sv eu_ram_1r1w.sv eu_fifo_ram.sv eu_fifo.sv eu_skid.sv eu_rr_arb.sv eu_popcount.sv eu_seq_step.sv eu_seq_dies.sv eu_seq_disp.sv eu_seq_admit.sv eu_seq_rebuild.sv eu_seq_end.sv eu_seq_arb.sv eu_seq_table.sv eu_seq.sv eu_formal_reset.sv eu_seq_sweep_formal.sv
prep -top eu_seq_sweep_formal
flatten
# Every job-table source other than the sweep, the flags the sweep reads and
# the end-queue room become free signals, so the proof holds for any traffic.
cutpoint w:u_dut.u_arb.sweep_want w:u_dut.end_space w:u_dut.u_arb.head_busy w:u_dut.u_arb.take_note w:u_dut.u_arb.take_rebuild w:u_dut.take_req
opt_clean
memory_map

[files]
../../../rtl/pkg/eu_pkg.sv
../../../rtl/seq/eu_seq_pkg.sv
../../../rtl/if/eu_arrival_if.sv
../../../rtl/if/eu_ctx_if.sv
../../../rtl/if/eu_dispatch_if.sv
../../../rtl/if/eu_gate_clr_if.sv
../../../rtl/if/eu_ms_dispatch_if.sv
../../../rtl/if/eu_note_if.sv
../../../rtl/if/eu_rec_if.sv
../../../rtl/if/eu_slot_rel_if.sv
../../../rtl/if/eu_status_req_if.sv
../../../rtl/if/eu_verdict_if.sv
../../../rtl/if/eu_rebuild_if.sv
../../../rtl/if/eu_member_if.sv
../../../rtl/if/eu_patrol_if.sv
../../../rtl/lib/eu_ram_1r1w.sv
../../../rtl/lib/eu_fifo_ram.sv
../../../rtl/lib/eu_fifo.sv
../../../rtl/lib/eu_skid.sv
../../../rtl/lib/eu_rr_arb.sv
../../../rtl/lib/eu_popcount.sv
../../../rtl/seq/eu_seq_step.sv
../../../rtl/seq/eu_seq_dies.sv
../../../rtl/seq/eu_seq_disp.sv
../../../rtl/seq/eu_seq_admit.sv
../../../rtl/seq/eu_seq_rebuild.sv
../../../rtl/seq/eu_seq_end.sv
../../../rtl/seq/eu_seq_arb.sv
../../../rtl/seq/eu_seq_table.sv
../../../rtl/seq/eu_seq.sv
../eu_formal_common.svh
../eu_formal_reset.sv
eu_seq_sweep_formal.sv
