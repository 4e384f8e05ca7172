# Equivalence of mutant m14 (dv/mutants/mutants.list) with the original divider, run by
# dv/mutants/run_mutant.sh with @GOLD@ and @GATE@ replaced by the original and the
# mutated wh_execute_div.sv. The mutant changes the default branch of the state case; the
# state is a two-bit enumeration of four named states, all of which have their own
# branch, so the default is unreachable and the two designs must be equivalent.
[gold]
read_slang @ROOT@/rtl/pkg/wh_cfg_pkg.sv @ROOT@/rtl/pkg/wh_isa_pkg.sv @ROOT@/rtl/pkg/wh_core_pkg.sv @ROOT@/rtl/execute/wh_execute_pkg.sv @GOLD@ --top wh_execute_div
prep -top wh_execute_div
memory_map
opt_clean

[gate]
read_slang @ROOT@/rtl/pkg/wh_cfg_pkg.sv @ROOT@/rtl/pkg/wh_isa_pkg.sv @ROOT@/rtl/pkg/wh_core_pkg.sv @ROOT@/rtl/execute/wh_execute_pkg.sv @GATE@ --top wh_execute_div
prep -top wh_execute_div
memory_map
opt_clean

[strategy sby]
use sby
depth 4
engine smtbmc yices
