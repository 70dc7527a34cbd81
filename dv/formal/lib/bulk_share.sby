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
read_slang -G N=3 --top eu_bulk_share_formal eu_pkg.sv eu_slot_rd_if.sv eu_formal_reset.sv eu_pass_count.sv eu_open_wait.sv eu_rr_arb.sv eu_owner_lock.sv eu_ram_1r1w.sv eu_fifo_ram.sv eu_fifo.sv eu_skid.sv eu_bulk_core.sv eu_bulk_share.sv eu_bulk_share_formal.sv
prep -top eu_bulk_share_formal
memory_map

[files]
../../../rtl/pkg/eu_pkg.sv
../../../rtl/if/eu_slot_rd_if.sv
../eu_formal_common.svh
../eu_formal_reset.sv
../../../rtl/lib/eu_pass_count.sv
../../../rtl/lib/eu_open_wait.sv
../../../rtl/lib/eu_rr_arb.sv
../../../rtl/lib/eu_owner_lock.sv
../../../rtl/lib/eu_ram_1r1w.sv
../../../rtl/lib/eu_fifo_ram.sv
../../../rtl/lib/eu_fifo.sv
../../../rtl/lib/eu_skid.sv
../../../rtl/lib/eu_bulk_core.sv
../../../rtl/lib/eu_bulk_share.sv
eu_bulk_share_formal.sv
