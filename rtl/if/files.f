rtl/if/eu_arrival_if.sv
rtl/if/eu_beat_if.sv
rtl/if/eu_ctx_if.sv
rtl/if/eu_dec_res_if.sv
rtl/if/eu_dispatch_if.sv
rtl/if/eu_gate_clr_if.sv
rtl/if/eu_llr_if.sv
rtl/if/eu_ms_dispatch_if.sv
rtl/if/eu_note_if.sv
rtl/if/eu_rec_if.sv
rtl/if/eu_slot_rd_if.sv
rtl/if/eu_slot_rel_if.sv
rtl/if/eu_status_req_if.sv
rtl/if/eu_verdict_if.sv
rtl/if/eu_rebuild_if.sv
rtl/if/eu_member_if.sv
rtl/if/eu_member_beat_if.sv
rtl/if/eu_patrol_if.sv
