-f dv/model/wh_model_pkg.f
dv/model/wh_model_run.sv
