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
read_slang -G WIDTH=3 --top eu_slice_pair_formal eu_formal_reset.sv eu_skid.sv eu_slice_pair.sv eu_slice_pair_formal.sv
prep -top eu_slice_pair_formal
memory_map

[files]
../eu_formal_common.svh
../eu_formal_reset.sv
../../../rtl/lib/eu_skid.sv
../../../rtl/lib/eu_slice_pair.sv
eu_slice_pair_formal.sv
