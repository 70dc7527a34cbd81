rtl/seq/eu_seq_chk.sv
