-f dv/tb/wh_tb_common.f
-f dv/unit/decode/decode_rtl.f
+incdir+dv/model
dv/assert/wh_decode_chk.sv
dv/unit/decode/tb_decode_pkg.sv
dv/unit/decode/tb_decode_rvc_ref_pkg.sv
dv/unit/decode/tb_decode.sv
