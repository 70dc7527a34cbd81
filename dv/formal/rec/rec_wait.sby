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
read_slang -G WAITERS=4 -G MSHRS=4 --top eu_rec_wait_formal eu_pkg.sv eu_formal_reset.sv eu_rr_arb.sv eu_rec_wait.sv eu_rec_wait_formal.sv
prep -top eu_rec_wait_formal
memory_map

[files]
../../../rtl/pkg/eu_pkg.sv
../eu_formal_common.svh
../eu_formal_reset.sv
../../../rtl/lib/eu_rr_arb.sv
../../../rtl/rec/eu_rec_wait.sv
eu_rec_wait_formal.sv
