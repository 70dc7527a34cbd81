rtl/lib/eu_edge_pkg.sv
rtl/lib/eu_ram_sp_macro.sv
rtl/lib/eu_ram_rf_macro.sv
rtl/lib/eu_ram_1rw_macro.sv
rtl/lib/eu_ram_1r1w_macro.sv
rtl/lib/eu_ram_1rw.sv
rtl/lib/eu_ram_1r1w.sv
rtl/lib/eu_fifo_ram.sv
rtl/lib/eu_fifo.sv
rtl/lib/eu_fifo_head.sv
rtl/lib/eu_skid.sv
rtl/lib/eu_slice_pair.sv
rtl/lib/eu_rr_arb.sv
rtl/lib/eu_crc16_adv.sv
rtl/lib/eu_crc16_data.sv
rtl/lib/eu_crc16_step.sv
rtl/lib/eu_crc16_cw.sv
rtl/lib/eu_rotator.sv
rtl/lib/eu_popcount.sv
rtl/lib/eu_or_tree.sv
rtl/lib/eu_syn_rotate.sv
rtl/lib/eu_syn_fold.sv
rtl/lib/eu_syn_contrib.sv
rtl/lib/eu_syn_acc.sv
rtl/lib/eu_owner_lock.sv
rtl/lib/eu_bulk_core.sv
rtl/lib/eu_bulk_share.sv
rtl/lib/eu_res_merge.sv
rtl/lib/eu_res_out.sv
rtl/lib/eu_rec_arb.sv
