`verilator_config
// Waivers for `verilator --lint-only -Wall` on the FP execution units, each linted alone
// as its own top (make lint: lint-verilator-wh_fpu_*), in addition to the waivers of the
// shipped configurations.

// The FPU package holds the constants of all four units (FMA, divide/square root,
// non-arithmetic, conversion); a unit linted alone uses only its own and the shared ones.
lint_off -rule UNUSEDPARAM -file "*rtl/fpu/wh_fpu_pkg.sv"

// The FP units import only the kill record and its helpers from the execute package; its
// port numbering and latencies are the integer execute unit's.
lint_off -rule UNUSEDPARAM -file "*rtl/execute/wh_execute_pkg.sv"
