-f dv/model/wh_model_pkg.f
dv/unit/model/tb_model_fp.sv
