rtl/bf/eu_bf_chk.sv
rtl/bf/eu_bf_core_chk.sv
rtl/bf/eu_bf_array_chk.sv
