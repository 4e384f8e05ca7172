-f dv/tb/wh_tb_common.f
rtl/pkg/wh_cfg_pkg.sv
rtl/pkg/wh_isa_pkg.sv
rtl/pkg/wh_core_pkg.sv
rtl/if/wh_rob_alloc_if.sv
rtl/if/wh_complete_if.sv
rtl/if/wh_commit_if.sv
rtl/if/wh_branch_if.sv
rtl/if/wh_flush_if.sv
rtl/if/wh_ftq_read_if.sv
rtl/if/wh_trap_if.sv
rtl/if/wh_trace_if.sv
rtl/if/wh_prf_read_if.sv
rtl/if/wh_perf_if.sv
-f rtl/common/wh_common.f
-f rtl/rob/wh_rob.f
dv/assert/wh_rob_chk.sv
dv/unit/common/tb_common_pkg.sv
dv/unit/rob/tb_rob.sv
