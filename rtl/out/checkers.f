rtl/out/eu_out_chk.sv
