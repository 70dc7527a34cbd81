rtl/ms/eu_ms_pkg.sv
rtl/ms/eu_ms_lane_rot.sv
rtl/ms/eu_ms_check.sv
rtl/ms/eu_ms_read.sv
rtl/ms/eu_ms_write.sv
rtl/ms/eu_ms_syn.sv
rtl/ms/eu_ms_unload.sv
rtl/ms/eu_ms.sv
