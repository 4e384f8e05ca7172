// wh_mmu_check: response of one L1 TLB lookup (translation mode, faults, memory map).
//
// Function: from the request, the translation context and the matching L1 entry, forms
//   exactly one of hit (paddr, io), fault (access or page fault of the access type) or
//   miss or dirty wait, in the priority of the MMU chapter: untranslated pass-through and
//   its width check; non-canonical Sv39 address; no entry; negative entry; permission
//   (SUM, MXR, U rules); A clear, or a non-speculative store with D clear (miss, so that a
//   walk sets the bits); a speculative store with D clear (dirty wait: D is set only for a
//   store that can no longer be squashed); leaf PPN beyond the physical width; memory map
//   (fetch from the I/O region faults).
// Latency: combinational; the L1 TLB registers the result.
// Handshakes: none.
module wh_mmu_check (
  // Request
  input  logic                        req_valid,
  input  wh_core_pkg::vaddr_t         vaddr,
  input  wh_core_pkg::tlb_access_e    access,
  input  logic                        nonspec,
  // Translation context: translated (Sv39 and not M), effective privilege, SUM, MXR
  input  logic                        translated,
  input  wh_isa_pkg::priv_e           priv,
  input  logic                        sum,
  input  logic                        mxr,
  // Matching entry of the L1 TLB
  input  logic                        hit,
  input  wh_mmu_pkg::tlb_entry_t      entry,
  // Response
  output logic                        resp_valid,
  output logic                        resp_miss,
  output wh_core_pkg::paddr_t         resp_paddr,
  output logic                        resp_io,
  output logic                        resp_exc_valid,
  output wh_isa_pkg::exc_code_e       resp_exc_code,
  output logic                        resp_dirty_wait
);
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_mmu_pkg::*;

  logic above_paddr;
  logic canonical;
  logic permitted;
  logic needs_a;
  logic needs_d;
  paddr_t paddr;
  logic io;

  assign above_paddr = |vaddr[63:PADDR_BITS];
  assign canonical = (vaddr[63:SV39_VADDR_BITS-1] == '0) || (vaddr[63:SV39_VADDR_BITS-1] == '1);
  assign permitted = perm_ok(entry.perm, access, priv, sum, mxr);
  assign needs_a = !entry.a;
  assign needs_d = (access == TLB_STORE) && !entry.d;
  assign paddr = translated ? xlate_paddr(entry.ppn, entry.tag.size, vaddr[29:0]) :
      vaddr[PADDR_BITS-1:0];
  assign io = in_io_region(paddr);

  // Outcome in priority order; every request gets exactly one of hit, fault, miss or dirty
  // wait
  always_comb begin
    resp_miss = 1'b0;
    resp_dirty_wait = 1'b0;
    resp_exc_valid = 1'b0;
    resp_exc_code = EXC_INSN_ACCESS;
    if (!translated) begin
      if (above_paddr) begin
        resp_exc_valid = 1'b1;
        resp_exc_code = access_fault(access);
      end
    end else if (!canonical) begin
      resp_exc_valid = 1'b1;
      resp_exc_code = page_fault(access);
    end else if (!hit) begin
      resp_miss = 1'b1;
    end else if (entry.pf) begin
      resp_exc_valid = 1'b1;
      resp_exc_code = page_fault(access);
    end else if (entry.af) begin
      resp_exc_valid = 1'b1;
      resp_exc_code = access_fault(access);
    end else if (!permitted) begin
      resp_exc_valid = 1'b1;
      resp_exc_code = page_fault(access);
    end else if (needs_a || (needs_d && nonspec)) begin
      resp_miss = 1'b1;
    end else if (needs_d) begin
      resp_dirty_wait = 1'b1;
    end else if (entry.paddr_err) begin
      resp_exc_valid = 1'b1;
      resp_exc_code = access_fault(access);
    end
    // Memory map: instruction fetch from the I/O region outside the debug page faults
    if (!resp_miss && !resp_dirty_wait && !resp_exc_valid && io && access == TLB_FETCH &&
        (paddr - DEBUG_REGION_BASE) > (DEBUG_REGION_LIMIT - DEBUG_REGION_BASE)) begin
      resp_exc_valid = 1'b1;
      resp_exc_code = EXC_INSN_ACCESS;
    end
    if (!req_valid) begin
      resp_miss = 1'b0;
      resp_dirty_wait = 1'b0;
      resp_exc_valid = 1'b0;
    end
  end

  // resp_valid marks every answer; a hit is resp_valid without miss, fault or dirty wait
  assign resp_valid = req_valid;
  assign resp_paddr = paddr;
  assign resp_io = io;

endmodule
