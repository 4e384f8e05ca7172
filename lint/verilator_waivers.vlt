`verilator_config
// Waivers for `verilator --lint-only -Wall` on the shipped configurations (make lint).
// Each waiver is one lint_off line naming the rule, the file and, where it can, the signal
// (-match), with the reason in a comment above it. -file patterns match the path as the
// file lists give it (relative to the repository root).

// The packages define complete encoding sets (opcodes, CSR addresses, fields, causes) and
// configuration limits; a design uses only some of each, so an unused package constant
// is not a fault. Parameters and localparams of modules stay checked.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/*_pkg.sv"

// cfg_check tests only the fields of the configuration record that have constraints; the
// other fields of its argument are free.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/wh_cfg_pkg.sv" -match "*function variable*'cfg'*"

// `interrupt` is the field name the privileged architecture uses for a trap's interrupt
// bit; the warning only says that Verilator renames the symbol in the C++ it generates.
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/wh_core_pkg.sv" -match "*'interrupt'*"

// The top level's inputs and synchronized levels (AXI responses, interrupts, mtime,
// boot_addr, hart_id) have no consumer until the units that use them are instantiated.
// This line goes when the last such unit is in the top.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/wh_core.sv"
