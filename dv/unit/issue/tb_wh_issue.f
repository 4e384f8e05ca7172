-f dv/tb/wh_tb_common.f
rtl/pkg/wh_cfg_pkg.sv
rtl/pkg/wh_isa_pkg.sv
rtl/pkg/wh_core_pkg.sv
rtl/if/wh_iq_alloc_if.sv
rtl/if/wh_issue_if.sv
rtl/if/wh_wakeup_if.sv
rtl/if/wh_branch_if.sv
rtl/if/wh_flush_if.sv
rtl/if/wh_commit_if.sv
rtl/if/wh_mop_feedback_if.sv
rtl/if/wh_perf_if.sv
rtl/if/wh_csr_status_if.sv
rtl/common/wh_prio_enc_multi.sv
rtl/common/wh_age_matrix.sv
rtl/common/wh_flop_array.sv
-f rtl/issue/wh_issue.f
dv/assert/wh_issue_chk.sv
dv/assert/wh_age_matrix_chk.sv
dv/assert/wh_flop_array_chk.sv
+incdir+dv/unit/issue
dv/unit/issue/tb_issue_pkg.sv
dv/unit/issue/tb_issue_harness.sv
dv/unit/issue/tb_wh_issue.sv
