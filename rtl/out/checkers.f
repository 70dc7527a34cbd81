rtl/out/eu_out_chk.sv
rtl/out/eu_out_clean_chk.sv
