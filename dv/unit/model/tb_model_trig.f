-f dv/tb/wh_tb_common.f
-f dv/model/wh_model_pkg.f
+incdir+dv/tb
dv/unit/model/tb_model_trig.sv
