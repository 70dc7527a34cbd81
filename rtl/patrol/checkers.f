rtl/patrol/eu_patrol_chk.sv
