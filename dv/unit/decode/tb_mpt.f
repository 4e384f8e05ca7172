-f dv/tb/wh_tb_common.f
-f dv/unit/decode/decode_rtl.f
+incdir+dv/unit/decode
dv/assert/wh_mpt_chk.sv
dv/unit/decode/tb_decode_pkg.sv
dv/unit/decode/tb_mop_model_pkg.sv
dv/unit/decode/tb_mpt.sv
