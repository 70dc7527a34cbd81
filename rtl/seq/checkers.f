rtl/seq/eu_seq_chk.sv
rtl/seq/eu_seq_disp_chk.sv
