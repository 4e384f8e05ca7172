// wh_csr: trap and CSR unit (relative to the repository root). Needs the packages and the
// interfaces.
rtl/csr/wh_csr_pkg.sv
rtl/csr/wh_csr_file.sv
rtl/csr/wh_csr_access.sv
rtl/csr/wh_csr_trap.sv
rtl/csr/wh_csr_irq.sv
rtl/csr/wh_csr_trig.sv
rtl/csr/wh_csr.sv
