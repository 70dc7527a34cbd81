rtl/out/eu_out_ctx.sv
rtl/out/eu_out_gate.sv
rtl/out/eu_out_crc.sv
rtl/out/eu_out_clean.sv
rtl/out/eu_out_dec.sv
rtl/out/eu_out_fill.sv
rtl/out/eu_out_member.sv
rtl/out/eu_out.sv
