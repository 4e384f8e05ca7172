-f dv/tb/wh_tb_common.f
rtl/pkg/wh_cfg_pkg.sv
rtl/pkg/wh_isa_pkg.sv
rtl/pkg/wh_core_pkg.sv
rtl/if/wh_lsq_alloc_if.sv
rtl/if/wh_lsu_issue_if.sv
rtl/if/wh_tlb_if.sv
rtl/if/wh_dcache_ld_if.sv
rtl/if/wh_dcache_st_if.sv
rtl/if/wh_dcache_head_if.sv
rtl/if/wh_wakeup_if.sv
rtl/if/wh_complete_if.sv
rtl/if/wh_commit_if.sv
rtl/if/wh_branch_if.sv
rtl/if/wh_flush_if.sv
rtl/if/wh_csr_status_if.sv
rtl/if/wh_perf_if.sv
-f rtl/common/wh_common.f
-f rtl/lsu/wh_lsu.f
dv/assert/wh_lsu_chk.sv
+incdir+dv/unit/lsu
dv/unit/lsu/tb_lsu_pkg.sv
dv/unit/lsu/tb_lsu_mmu.sv
dv/unit/lsu/tb_lsu_dcache.sv
dv/unit/lsu/tb_lsu_harness.sv
dv/unit/lsu/tb_lsu.sv
