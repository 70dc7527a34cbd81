[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top eu_rec_arb_owed_formal eu_pkg.sv eu_rec_if.sv eu_formal_reset.sv eu_rec_arb_track.sv eu_skid.sv eu_slice_pair.sv eu_rec_arb.sv eu_rec_arb_owed_formal.sv
prep -top eu_rec_arb_owed_formal
memory_map

[files]
../../../rtl/pkg/eu_pkg.sv
../../../rtl/if/eu_rec_if.sv
../eu_formal_common.svh
../eu_formal_reset.sv
../../../rtl/lib/eu_rec_arb_track.sv
../../../rtl/lib/eu_skid.sv
../../../rtl/lib/eu_slice_pair.sv
../../../rtl/lib/eu_rec_arb.sv
eu_rec_arb_owed_formal.sv
