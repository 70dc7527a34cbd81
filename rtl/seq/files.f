rtl/seq/eu_seq_pkg.sv
rtl/seq/eu_seq_step.sv
rtl/seq/eu_seq_dies.sv
rtl/seq/eu_seq.sv
