-f dv/tb/wh_tb_common.f
-f rtl/common/wh_common.f
dv/assert/wh_ram_1r1w_chk.sv
dv/unit/common/tb_common_pkg.sv
dv/unit/common/tb_ram_1r1w.sv
