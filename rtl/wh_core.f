// Design sources of wh_core in compile order, relative to the repository root. Used by
// rtl/cfg/*.f (lint, elaboration, synthesis) and by the top-level benches.

// Packages, each after the packages it imports.
rtl/pkg/wh_cfg_pkg.sv
rtl/pkg/wh_isa_pkg.sv
rtl/pkg/wh_core_pkg.sv

// Interfaces between units (rtl/if), after the packages whose types they carry.
rtl/if/wh_axi_if.sv
rtl/if/wh_branch_if.sv
rtl/if/wh_commit_if.sv
rtl/if/wh_complete_if.sv
rtl/if/wh_csr_access_if.sv
rtl/if/wh_csr_status_if.sv
rtl/if/wh_dcache_head_if.sv
rtl/if/wh_dcache_ld_if.sv
rtl/if/wh_dcache_st_if.sv
rtl/if/wh_decode_if.sv
rtl/if/wh_fetch_if.sv
rtl/if/wh_flush_if.sv
rtl/if/wh_ftq_read_if.sv
rtl/if/wh_icache_if.sv
rtl/if/wh_iq_alloc_if.sv
rtl/if/wh_issue_if.sv
rtl/if/wh_lsq_alloc_if.sv
rtl/if/wh_lsu_issue_if.sv
rtl/if/wh_mem_if.sv
rtl/if/wh_mop_feedback_if.sv
rtl/if/wh_mpt_if.sv
rtl/if/wh_perf_if.sv
rtl/if/wh_pmu_csr_if.sv
rtl/if/wh_ptw_if.sv
rtl/if/wh_rob_alloc_if.sv
rtl/if/wh_sfence_if.sv
rtl/if/wh_tlb_if.sv
rtl/if/wh_trace_if.sv
rtl/if/wh_trap_if.sv
rtl/if/wh_wakeup_if.sv
rtl/if/wh_prf_read_if.sv

// Common cells.
-f rtl/common/wh_common.f

// Units: one file list per unit, rtl/<unit>/wh_<unit>.f. The execute unit's list includes
// the FP execution units (rtl/fpu/wh_fpu.f) after its package.
-f rtl/frontend/wh_frontend.f
-f rtl/icache/wh_icache.f
-f rtl/decode/wh_decode.f
-f rtl/rename/wh_rename.f
-f rtl/issue/wh_issue.f
-f rtl/execute/wh_execute.f
-f rtl/lsu/wh_lsu.f
-f rtl/dcache/wh_dcache.f
-f rtl/mmu/wh_mmu.f
-f rtl/biu/wh_biu.f
-f rtl/rob/wh_rob.f
-f rtl/csr/wh_csr.f
-f rtl/pmu/wh_pmu.f

// Top.
rtl/top/wh_core.sv
