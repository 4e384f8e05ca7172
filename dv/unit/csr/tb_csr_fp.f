-f dv/tb/wh_tb_common.f
rtl/pkg/wh_cfg_pkg.sv
rtl/pkg/wh_isa_pkg.sv
rtl/pkg/wh_core_pkg.sv
rtl/if/wh_trap_if.sv
rtl/if/wh_csr_access_if.sv
rtl/if/wh_csr_status_if.sv
rtl/if/wh_sfence_if.sv
rtl/if/wh_pmu_csr_if.sv
rtl/if/wh_perf_if.sv
rtl/if/wh_branch_if.sv
rtl/if/wh_issue_if.sv
rtl/if/wh_commit_if.sv
rtl/if/wh_flush_if.sv
-f rtl/csr/wh_csr.f
-f rtl/pmu/wh_pmu.f
dv/assert/wh_csr_chk.sv
dv/assert/wh_pmu_chk.sv
dv/unit/common/tb_common_pkg.sv
dv/unit/csr/tb_csr_fp.sv
