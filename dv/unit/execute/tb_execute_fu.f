-f dv/tb/wh_tb_common.f
rtl/pkg/wh_cfg_pkg.sv
rtl/pkg/wh_isa_pkg.sv
rtl/pkg/wh_core_pkg.sv
rtl/execute/wh_execute_pkg.sv
rtl/execute/wh_execute_alu.sv
rtl/execute/wh_execute_brcheck.sv
rtl/execute/wh_execute_mul.sv
rtl/execute/wh_execute_div.sv
dv/unit/execute/tb_execute_ref_pkg.sv
dv/unit/execute/tb_execute_fu.sv
