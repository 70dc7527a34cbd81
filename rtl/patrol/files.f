rtl/patrol/eu_patrol.sv
