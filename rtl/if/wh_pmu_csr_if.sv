// wh_pmu_csr_if: counter CSR accesses from the CSR unit to the performance monitor.
//
// The monitor holds mcycle, minstret, mhpmcounter3..10, mhpmevent3..10 and
// mcountinhibit. rd_addr is decoded combinationally: rd_hit says the address is a
// counter CSR of the monitor (including the user-level aliases cycle, instret and
// hpmcounterN) and rd_data is its value. wr_valid writes wr_data to wr_addr (the CSR
// unit has already checked privilege and read-only rules). time is not held here.
// stop_count (debug mode with dcsr.stopcount) stops every counter. count_priv is the
// privilege the mode-inhibit bits of mhpmevent apply to (M in debug mode). The monitor also
// decodes scountovf (its OF bits; the CSR unit applies the S-mode mcounteren mask).
// ovf_irq pulses (registered) when a counter overflows with its OF bit clear: the CSR unit
// sets mip.LCOFIP.
interface wh_pmu_csr_if;
  import wh_isa_pkg::*;

  csr_addr_t rd_addr;
  logic rd_hit;
  xlen_t rd_data;
  logic wr_valid;
  csr_addr_t wr_addr;
  xlen_t wr_data;
  logic stop_count;
  priv_e count_priv;
  logic ovf_irq;

  modport csr(
      output rd_addr, wr_valid, wr_addr, wr_data, stop_count, count_priv,
      input rd_hit, rd_data, ovf_irq
  );
  modport pmu(
      input rd_addr, wr_valid, wr_addr, wr_data, stop_count, count_priv,
      output rd_hit, rd_data, ovf_irq
  );
endinterface
