rtl/ingress/eu_ingress_held.sv
rtl/ingress/eu_ingress_bank_chk.sv
rtl/ingress/eu_ingress_pool_chk.sv
rtl/ingress/eu_ingress_store_chk.sv
rtl/ingress/eu_ingress_chk.sv
