rtl/precheck/eu_precheck.sv
