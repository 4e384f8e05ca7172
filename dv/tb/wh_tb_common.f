// Files that every bench compiles: the passing verdict (wh_tb_verdict_pkg with its DPI-C
// error count) and the reset guard of the bound checkers with its bench-level state. A
// bench's file list names this list first.
dv/tb/wh_tb_verdict_pkg.sv
dv/tb/wh_tb_verdict.cpp
dv/assert/wh_chk_pkg.sv
dv/assert/wh_chk_reset_guard.sv
