+incdir+dv/model
dv/model/eu_model_pkg.sv
