rtl/precheck/eu_precheck_chk.sv
