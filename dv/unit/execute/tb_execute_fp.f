// Unit bench of wh_execute's FP ports (tb_execute_fp) with the FPU benches' DPI-C
// reference, which is compiled without contraction or constant folding of FP expressions.
-f dv/tb/wh_tb_common.f
-CFLAGS -ffp-contract=off
-CFLAGS -frounding-math
-CFLAGS -fno-fast-math
+incdir+dv/unit/fpu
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
dv/assert/wh_fpu_fma_chk.sv
dv/unit/fpu/tb_fpu_pkg.sv
dv/unit/execute/tb_execute_fp.sv
dv/unit/fpu/tb_fpu_ref.c
