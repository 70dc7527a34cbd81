rtl/bf/eu_bf_core.sv
rtl/bf/eu_bf.sv
rtl/bf/eu_bf_array.sv
