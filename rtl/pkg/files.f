rtl/pkg/eu_pkg.sv
rtl/pkg/eu_code_pkg.sv
