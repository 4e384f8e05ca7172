// wh_csr_access_if: CSR access and SFENCE.VMA from lane 0 to the CSR unit.
//
// Lane 0 executes a FU_CSR instruction only when it is the oldest in the ROB. In EX it
// raises req_valid with the operation, the CSR address and the operand (rs1 value or
// zero-extended uimm); for SFENCE.VMA wdata is rs1's value (virtual address) and
// sfence_asid rs2's, with the *_valid flags false for x0. The CSR unit checks access
// rights and answers a CSR access in the next cycle: resp_rdata (old value, written to
// rd) or resp_illegal (no state changes); a legal write takes effect with the response.
// A legal SFENCE.VMA is answered once the MMU's invalidation is done (wh_sfence_if busy
// low), two or more cycles after the request; lane 0 waits for it. The instruction is
// serializing: the ROB flushes after it retires.
interface wh_csr_access_if;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  logic req_valid;
  csr_op_e req_op;
  csr_addr_t req_addr;
  xlen_t req_wdata;
  logic req_write;            // false for CSRRS/CSRRC with rs1 = x0 (read only)
  logic sfence_vaddr_valid;
  logic sfence_asid_valid;
  xlen_t sfence_asid;
  logic resp_valid;
  xlen_t resp_rdata;
  logic resp_illegal;

  modport exe(
      output req_valid, req_op, req_addr, req_wdata, req_write,
      output sfence_vaddr_valid, sfence_asid_valid, sfence_asid,
      input resp_valid, resp_rdata, resp_illegal
  );
  modport csr(
      input req_valid, req_op, req_addr, req_wdata, req_write,
      input sfence_vaddr_valid, sfence_asid_valid, sfence_asid,
      output resp_valid, resp_rdata, resp_illegal
  );
endinterface
