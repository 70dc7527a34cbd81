-f rtl/eu_core.f
rtl/top/eu_top_small.sv
