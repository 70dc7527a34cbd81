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
read_slang -G N=3 --top eu_owner_lock_formal eu_formal_reset.sv eu_pass_count.sv eu_owner_track.sv eu_rr_arb.sv eu_owner_lock.sv eu_owner_lock_formal.sv
prep -top eu_owner_lock_formal
memory_map

[files]
../eu_formal_common.svh
../eu_formal_reset.sv
../../../rtl/lib/eu_pass_count.sv
../../../rtl/lib/eu_owner_track.sv
../../../rtl/lib/eu_rr_arb.sv
../../../rtl/lib/eu_owner_lock.sv
eu_owner_lock_formal.sv
