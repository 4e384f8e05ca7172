+incdir+dv/model
dv/model/wh_model_pkg.sv
dv/model/wh_model_run.sv
