rtl/llr/eu_llr_read.sv
rtl/llr/eu_llr.sv
