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
read_slang -G MSHRS=4 -G ROW_W=2 -G SET_W=1 --top eu_rec_mshr_formal eu_pkg.sv eu_formal_reset.sv eu_rec_mshr_out.sv eu_rec_mshr_join.sv eu_rec_mshr.sv eu_rec_mshr_formal.sv
prep -top eu_rec_mshr_formal
memory_map

[files]
../../../rtl/pkg/eu_pkg.sv
../eu_formal_common.svh
../eu_formal_reset.sv
../../../rtl/rec/eu_rec_mshr_out.sv
../../../rtl/rec/eu_rec_mshr_join.sv
../../../rtl/rec/eu_rec_mshr.sv
eu_rec_mshr_formal.sv
