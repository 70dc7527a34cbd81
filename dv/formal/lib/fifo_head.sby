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
read_slang -G WIDTH=4 -G DEPTH=3 -G KIND=3 --top eu_queue_formal eu_formal_reset.sv eu_order_track.sv eu_fifo_ram.sv eu_ram_1r1w.sv eu_fifo.sv eu_fifo_head.sv eu_skid.sv eu_queue_formal.sv
prep -top eu_queue_formal
memory_map

[files]
../eu_formal_common.svh
../eu_formal_reset.sv
../../../rtl/lib/eu_order_track.sv
../../../rtl/lib/eu_fifo_ram.sv
../../../rtl/lib/eu_ram_1r1w.sv
../../../rtl/lib/eu_fifo.sv
../../../rtl/lib/eu_fifo_head.sv
../../../rtl/lib/eu_skid.sv
eu_queue_formal.sv
