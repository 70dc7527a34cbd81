rtl/rec/eu_rec_mshr_out.sv
rtl/rec/eu_rec_mshr_join.sv
rtl/rec/eu_rec_mshr_chk.sv
rtl/rec/eu_rec_chk.sv
rtl/rec/eu_rec_wait_chk.sv
