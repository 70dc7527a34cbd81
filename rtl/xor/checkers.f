rtl/xor/eu_xor_chk.sv
