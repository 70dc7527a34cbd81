rtl/lib/eu_rec_arb_track.sv
rtl/lib/eu_owner_track.sv
rtl/lib/eu_pass_count.sv
rtl/lib/eu_open_wait.sv
rtl/lib/eu_order_track.sv
rtl/lib/eu_order_chk.sv
rtl/lib/eu_ram_1rw_chk.sv
rtl/lib/eu_ram_1r1w_chk.sv
rtl/lib/eu_fifo_chk.sv
rtl/lib/eu_fifo_head_chk.sv
rtl/lib/eu_fifo_ram_chk.sv
rtl/lib/eu_skid_chk.sv
rtl/lib/eu_slice_pair_chk.sv
rtl/lib/eu_rr_arb_chk.sv
rtl/lib/eu_syn_contrib_chk.sv
rtl/lib/eu_syn_acc_chk.sv
rtl/lib/eu_owner_lock_chk.sv
rtl/lib/eu_bulk_core_chk.sv
rtl/lib/eu_bulk_share_chk.sv
rtl/lib/eu_res_merge_chk.sv
rtl/lib/eu_res_out_chk.sv
rtl/lib/eu_rec_arb_chk.sv
