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
read_slang -G NORMAL_SLOTS=2 -G SOFT_SLOTS=2 -G REBUILD_SLOTS=2 --top eu_ingress_pool_formal eu_pkg.sv eu_formal_reset.sv eu_popcount.sv eu_ingress_held.sv eu_ingress_pool.sv eu_ingress_pool_formal.sv
prep -top eu_ingress_pool_formal
memory_map

[files]
../../../rtl/pkg/eu_pkg.sv
../eu_formal_common.svh
../eu_formal_reset.sv
../../../rtl/lib/eu_popcount.sv
../../../rtl/ingress/eu_ingress_held.sv
../../../rtl/ingress/eu_ingress_pool.sv
eu_ingress_pool_formal.sv
