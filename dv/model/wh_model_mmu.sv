// wh_model_mmu: address translation and physical access checks of the reference
// model. Sv39 per the privileged specification: three-level walk from satp.PPN,
// 8-byte PTEs, canonical-address check, reserved PTE bits 63:54 (N and PBMT are
// not implemented), superpage alignment, R/W/X/U permissions with MXR and SUM, and
// the hardware A/D update: A is set on any access and D on a store, by an atomic
// write of the PTE before the access. The model has no TLB: every access walks
// the current page table, which matches a core only while software follows the
// sfence.vma rules. Physical addresses at or above 2^pa_bits, PTEs in the I/O
// region and the access-fault regions given by the bench raise access faults; a
// one-time fault region (a transient bus error) faults the first access that reaches it
// and is then gone (a quiet lookup, a fetch translation without A/D update, leaves it).
class wh_model_mmu;
  localparam int PTE_V = 0;
  localparam int PTE_R = 1;
  localparam int PTE_W = 2;
  localparam int PTE_X = 3;
  localparam int PTE_U = 4;
  localparam int PTE_A = 6;
  localparam int PTE_D = 7;

  wh_model_mem mem;
  wh_model_csr csr;
  int unsigned pa_bits = 40;
  protected bit [63:0] fault_base[$];
  protected bit [63:0] fault_limit[$];
  protected bit [63:0] once_base[$];
  protected bit [63:0] once_limit[$];

  function new(wh_model_mem mem_i, wh_model_csr csr_i);
    mem = mem_i;
    csr = csr_i;
  endfunction

  // Physical range [base, base + size) answers with a bus error (access fault).
  function void add_access_fault_region(bit [63:0] base, bit [63:0] size);
    fault_base.push_back(base);
    fault_limit.push_back(base + size);
  endfunction

  // The next access of physical range [base, base + size) answers with a bus error once.
  function void add_access_fault_once(bit [63:0] base, bit [63:0] size);
    once_base.push_back(base);
    once_limit.push_back(base + size);
  endfunction

  function void clear_access_fault_regions();
    fault_base.delete();
    fault_limit.delete();
    once_base.delete();
    once_limit.delete();
  endfunction

  static function bit is_io(bit [63:0] pa);
    return pa < IO_REGION_LIMIT;
  endfunction

  // True when an access to physical address pa is refused with an access fault. A
  // one-time fault region that answers is used up unless consume is 0 (a quiet lookup).
  function bit pa_fault(bit [63:0] pa, bit consume = 1'b1);
    if (pa_bits < 64 && (pa >> pa_bits) != 64'd0) return 1'b1;
    foreach (fault_base[i]) if (pa >= fault_base[i] && pa < fault_limit[i]) return 1'b1;
    foreach (once_base[i]) begin
      if (pa >= once_base[i] && pa < once_limit[i]) begin
        if (consume) begin
          once_base.delete(i);
          once_limit.delete(i);
        end
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  static function bit [63:0] access_fault_cause(wh_acc_e acc);
    case (acc)
      ACC_FETCH: return EXC_INSN_ACCESS;
      ACC_LOAD: return EXC_LOAD_ACCESS;
      ACC_STORE: return EXC_STORE_ACCESS;
      default: return EXC_STORE_ACCESS;
    endcase
  endfunction

  static function bit [63:0] page_fault_cause(wh_acc_e acc);
    case (acc)
      ACC_FETCH: return EXC_INSN_PAGE_FAULT;
      ACC_LOAD: return EXC_LOAD_PAGE_FAULT;
      ACC_STORE: return EXC_STORE_PAGE_FAULT;
      default: return EXC_STORE_PAGE_FAULT;
    endcase
  endfunction

  // Translates va for an access of kind acc. Returns 1 and the cause on a fault.
  // update_ad = 0 checks the mapping without writing the PTE (a failing SC).
  function bit translate(input bit [63:0] va, input wh_acc_e acc, input bit update_ad,
                         output bit [63:0] pa, output bit [63:0] cause);
    bit [1:0]  eff;
    bit [63:0] a;
    bit [63:0] pte;
    bit [63:0] pte_addr;
    bit [8:0]  vpn[3];
    int        level;
    bit        leaf;
    bit        consume;
    // A fetch translation without A/D update is a quiet lookup (instruction bits of a
    // record, ebreak check): it does not use up a one-time fault
    consume = update_ad || acc != ACC_FETCH;
    eff = (acc == ACC_FETCH) ? csr.priv : csr.data_priv();
    pa = va;
    cause = '0;
    if (eff == PRV_M || csr.satp[63:60] == 4'd0) begin
      if (pa_fault(pa, consume)) begin
        cause = access_fault_cause(acc);
        return 1'b1;
      end
      return 1'b0;
    end
    // Sv39: bits 63:39 must equal bit 38.
    if (va[63:39] != {25{va[38]}}) begin
      cause = page_fault_cause(acc);
      return 1'b1;
    end
    vpn[0] = va[20:12];
    vpn[1] = va[29:21];
    vpn[2] = va[38:30];
    a = {8'd0, csr.satp[43:0], 12'd0};
    leaf = 1'b0;
    level = 2;
    pte = '0;
    pte_addr = '0;
    while (!leaf) begin
      pte_addr = a + {52'd0, vpn[level], 3'b000};
      if (is_io(pte_addr) || pa_fault(pte_addr, consume)) begin
        cause = access_fault_cause(acc);
        return 1'b1;
      end
      pte = mem.read(pte_addr, 8);
      if (!pte[PTE_V] || (!pte[PTE_R] && pte[PTE_W]) || pte[63:54] != 10'd0) begin
        cause = page_fault_cause(acc);
        return 1'b1;
      end
      if (pte[PTE_R] || pte[PTE_X]) begin
        leaf = 1'b1;
      end else begin
        if (level == 0) begin
          cause = page_fault_cause(acc);
          return 1'b1;
        end
        level--;
        a = {8'd0, pte[53:10], 12'd0};
      end
    end
    if (!permitted(pte, acc, eff)) begin
      cause = page_fault_cause(acc);
      return 1'b1;
    end
    // A superpage PTE must have its low PPN fields zero.
    if ((level == 2 && pte[27:10] != 18'd0) || (level == 1 && pte[18:10] != 9'd0)) begin
      cause = page_fault_cause(acc);
      return 1'b1;
    end
    if (update_ad && (!pte[PTE_A] || (acc == ACC_STORE && !pte[PTE_D]))) begin
      pte[PTE_A] = 1'b1;
      if (acc == ACC_STORE) pte[PTE_D] = 1'b1;
      mem.write(pte_addr, pte, 8);
    end
    case (level)
      2: pa = {8'd0, pte[53:28], va[29:0]};
      1: pa = {8'd0, pte[53:19], va[20:0]};
      default: pa = {8'd0, pte[53:10], va[11:0]};
    endcase
    if (pa_fault(pa, consume)) begin
      cause = access_fault_cause(acc);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Leaf permission check for effective privilege eff.
  function bit permitted(bit [63:0] pte, wh_acc_e acc, bit [1:0] eff);
    case (acc)
      ACC_FETCH: if (!pte[PTE_X]) return 1'b0;
      ACC_LOAD: begin
        if (!(pte[PTE_R] || (csr.mstatus[wh_model_csr::MS_MXR] && pte[PTE_X]))) return 1'b0;
      end
      ACC_STORE: if (!pte[PTE_W]) return 1'b0;
      default: return 1'b0;
    endcase
    if (eff == PRV_U && !pte[PTE_U]) return 1'b0;
    if (eff == PRV_S && pte[PTE_U]) begin
      if (acc == ACC_FETCH) return 1'b0;
      if (!csr.mstatus[wh_model_csr::MS_SUM]) return 1'b0;
    end
    return 1'b1;
  endfunction
endclass
