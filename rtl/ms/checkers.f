rtl/ms/eu_ms_chk.sv
