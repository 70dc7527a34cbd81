rtl/llr/eu_llr_chk.sv
