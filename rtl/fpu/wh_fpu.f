// FP execution units (rtl/fpu), relative to the repository root. Needs the packages of
// rtl/wh_core.f and rtl/execute/wh_execute_pkg.sv before it. Part of wh_core through the
// execute unit's file list (rtl/execute/wh_execute.f); the unit benches and the lint of each
// unit alone read it directly.
rtl/fpu/wh_fpu_pkg.sv
rtl/fpu/wh_fpu_fma_unpack.sv
rtl/fpu/wh_fpu_fma_prep.sv
rtl/fpu/wh_fpu_fma_csa_tree.sv
rtl/fpu/wh_fpu_fma_booth.sv
rtl/fpu/wh_fpu_fma_expo.sv
rtl/fpu/wh_fpu_fma_tree.sv
rtl/fpu/wh_fpu_fma_lzc.sv
rtl/fpu/wh_fpu_fma_add.sv
rtl/fpu/wh_fpu_fma_round.sv
rtl/fpu/wh_fpu_fma_ws.sv
rtl/fpu/wh_fpu_fma.sv
rtl/fpu/wh_fpu_misc_class.sv
rtl/fpu/wh_fpu_misc_stage.sv
rtl/fpu/wh_fpu_misc_result.sv
rtl/fpu/wh_fpu_misc.sv
rtl/fpu/wh_fpu_misc_lzc.sv
rtl/fpu/wh_fpu_misc_round.sv
rtl/fpu/wh_fpu_divsqrt_step.sv
rtl/fpu/wh_fpu_divsqrt.sv
rtl/fpu/wh_fpu_cvt.sv
