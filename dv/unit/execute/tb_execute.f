-f dv/tb/wh_tb_common.f
rtl/pkg/wh_cfg_pkg.sv
rtl/pkg/wh_isa_pkg.sv
rtl/pkg/wh_core_pkg.sv
rtl/if/wh_issue_if.sv
rtl/if/wh_wakeup_if.sv
rtl/if/wh_complete_if.sv
rtl/if/wh_branch_if.sv
rtl/if/wh_flush_if.sv
rtl/if/wh_commit_if.sv
rtl/if/wh_lsu_issue_if.sv
rtl/if/wh_csr_access_if.sv
rtl/if/wh_ftq_read_if.sv
rtl/if/wh_prf_read_if.sv
rtl/if/wh_perf_if.sv
rtl/common/wh_flop_array.sv
-f rtl/execute/wh_execute.f
dv/assert/wh_execute_chk.sv
dv/assert/wh_flop_array_chk.sv
dv/unit/execute/tb_execute_ref_pkg.sv
dv/unit/execute/tb_execute.sv
