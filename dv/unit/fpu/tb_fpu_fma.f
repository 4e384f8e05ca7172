// Unit bench of the FP FMA pipe (tb_fpu_fma) with the DPI-C reference, which is
// compiled without contraction or constant folding of FP expressions.
-f dv/tb/wh_tb_common.f
-CFLAGS -ffp-contract=off
-CFLAGS -frounding-math
-CFLAGS -fno-fast-math
+incdir+dv/unit/fpu
rtl/pkg/wh_cfg_pkg.sv
rtl/pkg/wh_isa_pkg.sv
rtl/pkg/wh_core_pkg.sv
rtl/execute/wh_execute_pkg.sv
-f rtl/fpu/wh_fpu.f
dv/assert/wh_fpu_misc_stage_chk.sv
dv/assert/wh_fpu_fma_chk.sv
dv/unit/fpu/tb_fpu_pkg.sv
dv/unit/fpu/tb_fpu_fma.sv
dv/unit/fpu/tb_fpu_ref.c
