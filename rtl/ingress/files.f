rtl/ingress/eu_ingress_bank.sv
rtl/ingress/eu_ingress_pool.sv
rtl/ingress/eu_ingress_store.sv
rtl/ingress/eu_ingress.sv
