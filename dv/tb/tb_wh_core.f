-f dv/tb/wh_tb_common.f
-f rtl/wh_core.f
-f dv/model/wh_model_pkg.f
// Bound checkers of the units (each file binds its checker into every instance)
dv/assert/wh_frontend_chk.sv
dv/assert/wh_frontend_ftq_chk.sv
dv/assert/wh_frontend_align_chk.sv
dv/assert/wh_frontend_ibuf_chk.sv
dv/assert/wh_icache_chk.sv
dv/assert/wh_decode_chk.sv
dv/assert/wh_decode_mop_detect_chk.sv
dv/assert/wh_decode_mop_train_chk.sv
dv/assert/wh_mpt_chk.sv
dv/assert/wh_rename_chk.sv
dv/assert/wh_issue_chk.sv
dv/assert/wh_execute_chk.sv
dv/assert/wh_lsu_chk.sv
dv/assert/wh_dcache_chk.sv
dv/assert/wh_biu_chk.sv
dv/assert/wh_axi_async_bridge_chk.sv
dv/assert/wh_mmu_chk.sv
dv/assert/wh_rob_chk.sv
dv/assert/wh_csr_chk.sv
dv/assert/wh_pmu_chk.sv
dv/assert/wh_flop_array_chk.sv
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
// Bench probes of cover points (each file binds its probe into every instance)
dv/tb/wh_tb_probe_issue.sv
dv/tb/wh_tb_probe_rob.sv
dv/tb/wh_tb_cov_fp_probe.sv
dv/tb/wh_tb_probe_walk_ad.sv
dv/tb/wh_tb_events.sv
dv/tb/wh_tb_event_ref.sv
dv/tb/tb_wh_core.sv
