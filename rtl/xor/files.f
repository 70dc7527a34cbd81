rtl/xor/eu_xor_lowest.sv
rtl/xor/eu_xor_data.sv
rtl/xor/eu_xor.sv
