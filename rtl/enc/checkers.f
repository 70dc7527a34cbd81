rtl/enc/eu_enc_chk.sv
