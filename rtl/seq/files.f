rtl/seq/eu_seq_pkg.sv
rtl/seq/eu_seq_step.sv
rtl/seq/eu_seq_dies.sv
rtl/seq/eu_seq_disp.sv
rtl/seq/eu_seq_admit.sv
rtl/seq/eu_seq_rebuild.sv
rtl/seq/eu_seq_end.sv
rtl/seq/eu_seq_arb.sv
rtl/seq/eu_seq_table.sv
rtl/seq/eu_seq.sv
