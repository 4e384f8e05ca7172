-f dv/tb/wh_tb_common.f
-f dv/model/wh_model_pkg.f
+incdir+dv/tb
dv/tb/wh_tb_axi_if.sv
dv/tb/wh_tb_axi_master_if.sv
dv/tb/wh_tb_trace_if.sv
dv/tb/wh_tb_irq_if.sv
dv/tb/wh_tb_debug_if.sv
dv/tb/wh_tb_reset_if.sv
dv/tb/wh_tb_mtime_if.sv
dv/tb/wh_tb_cover_pkg.sv
dv/tb/wh_tb_pkg.sv
dv/tb/tb_axi_mem_check.sv
