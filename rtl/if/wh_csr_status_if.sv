// wh_csr_status_if: architectural state that other units read every cycle.
//
// Driven from registers of the CSR unit. A change takes effect for instructions after
// the serializing instruction that made it (CSR writes and xRET flush after retiring),
// so no unit sees a value change under an instruction in flight.
interface wh_csr_status_if;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  priv_e priv;                // current privilege (fetch translation)
  priv_e ld_st_priv;          // effective privilege of loads and stores (MPRV)
  logic sum;
  logic mxr;
  satp_t satp;
  mwhctl_t mwhctl;            // feature enables
  // Debug triggers (decode matches the PC, the LSU load and store addresses)
  trig_cfg_t [NUM_TRIGGERS-1:0] trig;
  // FP state: decode makes F and D instructions illegal when FS is Off, and substitutes frm
  // for a DYN rounding mode (illegal when frm holds a reserved value)
  fs_e fs;
  logic [2:0] frm;

  modport csr(output priv, ld_st_priv, sum, mxr, satp, mwhctl, trig, fs, frm);
  modport sink(input priv, ld_st_priv, sum, mxr, satp, mwhctl, trig, fs, frm);
endinterface
