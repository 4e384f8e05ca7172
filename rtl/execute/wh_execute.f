// Execute unit (rtl/execute), relative to the repository root. Needs the packages, the
// interfaces (with rtl/if/wh_prf_read_if.sv) and the common cells of rtl/wh_core.f before it.
// The FP execution units (rtl/fpu) are part of it; they need wh_execute_pkg before them.
rtl/execute/wh_execute_pkg.sv
-f rtl/fpu/wh_fpu.f
rtl/execute/wh_execute_regfile.sv
rtl/execute/wh_execute_alu.sv
rtl/execute/wh_execute_brcheck.sv
rtl/execute/wh_execute_lane.sv
rtl/execute/wh_execute_bru.sv
rtl/execute/wh_execute_mul.sv
rtl/execute/wh_execute_div.sv
rtl/execute/wh_execute_mdu.sv
rtl/execute/wh_execute_mem.sv
rtl/execute/wh_execute_kill.sv
rtl/execute/wh_execute_fp_slots.sv
rtl/execute/wh_execute_fp_ws.sv
rtl/execute/wh_execute_fp_lane.sv
rtl/execute/wh_execute.sv
