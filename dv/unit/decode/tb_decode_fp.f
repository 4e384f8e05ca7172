-f dv/tb/wh_tb_common.f
-f dv/unit/decode/decode_rtl.f
dv/assert/wh_decode_chk.sv
dv/unit/common/tb_common_pkg.sv
dv/unit/decode/tb_decode_fp_ref_pkg.sv
dv/unit/decode/tb_decode_fp.sv
