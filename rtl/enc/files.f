rtl/enc/eu_enc_parity.sv
rtl/enc/eu_enc.sv
