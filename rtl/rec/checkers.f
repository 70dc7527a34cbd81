rtl/rec/eu_rec_mshr_chk.sv
rtl/rec/eu_rec_chk.sv
