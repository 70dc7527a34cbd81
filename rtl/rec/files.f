rtl/rec/eu_rec_pkg.sv
rtl/rec/eu_rec_mshr.sv
rtl/rec/eu_rec_wait.sv
rtl/rec/eu_rec_accept.sv
rtl/rec/eu_rec_walk.sv
rtl/rec/eu_rec_lookup.sv
rtl/rec/eu_rec_update.sv
rtl/rec/eu_rec.sv
