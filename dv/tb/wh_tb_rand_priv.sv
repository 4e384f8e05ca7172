// wh_tb_rand_priv: the random stream in S- or U-mode under Sv39 (priv = 1 or 0; 3 keeps
// the machine-mode stream of the parent classes). The prologue, in M-mode, writes
// medeleg and mideleg (random subsets of the delegable exceptions and of the supervisor
// interrupts), mcounteren and scounteren, satp (the first address space of
// wh_tb_rand_vm) after sfence.vma, mstatus (MPP, SUM for U-mode streams and at random
// for S-mode, MXR at random, SIE when interrupts are on), mie and mepc, and enters the
// stream with mret; a U-mode stream starts on its own 4 KiB page (the first page, with
// the handlers, is a supervisor page). x28 is the alias window's page 0. Segments:
// - satp (S-mode): switch to one of the two address spaces (the alias pages differ);
// - pte (S-mode): the alias pages 0 and 1 swapped in both address spaces by stores to
//   their PTEs, then sfence.vma for all, for the two addresses, for the two addresses
//   in each ASID, or for each ASID; no alias access lies between the stores and the
//   fence;
// - fault (with traps): loads and stores to the read-only, invalid and U-inverted
//   alias pages, loads, stores and jumps to non-canonical addresses, jumps to the
//   non-executable and the invalid alias page (the handler resumes at x1);
// - soft_irq (S-mode with interrupts): sip.SSIP set, taken in S-mode or in M-mode by
//   mideleg, cleared by the handler.
class wh_tb_rand_priv extends wh_tb_rand_memory;
  localparam bit [63:0] MEDELEG_CHOICES = 64'h0000_B33C;  // 2..5, 8, 9, 12, 13, 15
  localparam bit [63:0] MIDELEG_CHOICES = 64'h0000_0222;  // SSI, STI, SEI

  wh_tb_rand_vm     vm;
  bit [63:0]        medeleg;
  bit [63:0]        mideleg;
  bit [63:0]        mstatus;
  bit [63:0]        scounteren;
  protected int     pool_alias;
  protected int     pool_satp[2];

  function new();
    super.new();
    vm = new();
  endfunction

  protected virtual function void pick_weights();
    super.pick_weights();
    if (priv == 2'd3) return;
    vm.plan(priv == 2'd0, PT_BASE, DATA_BASE);
    pool_alias = code.new_label();
    pool_satp[0] = code.new_label();
    pool_satp[1] = code.new_label();
    medeleg = {$urandom(), $urandom()} & MEDELEG_CHOICES;
    mideleg = {$urandom(), $urandom()} & MIDELEG_CHOICES;
    scounteren = traps && chance(30) ? 64'd0 : 64'd7;
    mstatus = '0;
    mstatus[12:11] = priv;
    mstatus[14:13] = fp ? 2'b01 : 2'b00;  // FS Initial for F and D streams
    mstatus[18] = priv == 2'd0 || chance(50);  // SUM
    mstatus[19] = chance(30);  // MXR
    mstatus[1] = irq;  // SIE
    if (priv == 2'd1) begin
      w_seg[SEG_SATP] = urange(1, 3);
      w_seg[SEG_PTE] = urange(1, 3);
      if (irq) w_seg[SEG_SOFT_IRQ] = urange(1, 2);
    end
    if (traps) w_seg[SEG_FAULT] = urange(2, 5);
  endfunction

  protected virtual function bit gen_seg(int k);
    if (priv == 2'd3) return super.gen_seg(k);
    case (k)
      SEG_SATP: gen_satp();
      SEG_PTE: gen_pte();
      SEG_FAULT: begin
        gen_fault();
        add_cost(COST_TRAP);
      end
      SEG_SOFT_IRQ: begin
        emit(wh_tb_rv_asm::csr(3'd6, 5'd0, 12'h144, 5'd2));  // csrsi sip, SSIP
        add_cost(COST_TRAP);
      end
      default: return super.gen_seg(k);
    endcase
    return 1'b1;
  endfunction

  protected virtual function void gen_prologue();
    super.gen_prologue();
    if (priv == 2'd3) return;
    ld_label(code, X_ALIAS, pool_alias);
    li32(code, X_T1, 32'(medeleg));
    emit(wh_tb_rv_asm::csr(3'd1, 5'd0, 12'h302, X_T1));
    li32(code, X_T1, 32'(mideleg));
    emit(wh_tb_rv_asm::csr(3'd1, 5'd0, 12'h303, X_T1));
    emit(wh_tb_rv_asm::csr(3'd5, 5'd0, 12'h306, 5'd7));  // csrwi mcounteren, 7
    emit(wh_tb_rv_asm::csr(3'd5, 5'd0, 12'h106, 5'(scounteren)));
    ld_label(code, X_T1, pool_satp[0]);
    emit(wh_tb_rv_asm::csr(3'd1, 5'd0, 12'h180, X_T1));
    emit(wh_tb_rv_asm::sfence_vma(5'd0, 5'd0));
    li32(code, X_T1, 32'(mstatus));
    emit(wh_tb_rv_asm::csr(3'd1, 5'd0, 12'h300, X_T1));
    if (irq || buserr_irq) begin
      // MEIE, SEIE, MTIE, MSIE, SSIE; MBEI (bit 16)
      li32(code, X_T1, (irq ? 32'h0000_0A8A : 32'h0) | (buserr_irq ? 32'h0001_0000 : 32'h0));
      emit(wh_tb_rv_asm::csr(3'd1, 5'd0, 12'h304, X_T1));
    end
    la(code, X_T1, stream_label);
    emit(wh_tb_rv_asm::csr(3'd1, 5'd0, 12'h341, X_T1));
    emit(wh_tb_rv_asm::mret());
    if (priv == 2'd0) code.align_to(4096);
  endfunction

  protected virtual function void gen_appendix();
    super.gen_appendix();
    if (priv == 2'd3) return;
    code.align_to(8);
    code.place(pool_alias);
    void'(code.emit64(vm.alias_va + 64'h800));
    for (int t = 0; t < 2; t++) begin
      code.place(pool_satp[t]);
      void'(code.emit64(vm.satp[t]));
    end
  endfunction

  protected virtual function void write_tables(wh_tb_mem mem);
    super.write_tables(mem);
    if (priv != 2'd3) vm.build(mem);
  endfunction

  // ---------------------------------------------------------------------------
  // Segments
  // ---------------------------------------------------------------------------
  protected function void gen_satp();
    bit [4:0] t;
    t = any_free();
    ld_label(code, t, pool_satp[urange(0, 1)]);
    emit(wh_tb_rv_asm::csr(3'd1, 5'd0, 12'h180, t));
    if (chance(30)) emit(wh_tb_rv_asm::sfence_vma(5'd0, 5'd0));
  endfunction

  protected function void gen_pte();
    bit [4:0] a;
    bit [4:0] p0;
    bit [4:0] p1;
    bit [4:0] t;
    bit [4:0] s0;
    bit [4:0] s1;
    a  = any_free();
    p0 = free_except(a);
    p1 = free_except(a, p0);
    for (int k = 0; k < 2; k++) begin
      li32(code, a, 32'(vm.alias_pte[k][0]));
      emit(wh_tb_rv_asm::load(3'd3, p0, a, 12'd0));
      emit(wh_tb_rv_asm::load(3'd3, p1, a, 12'd8));
      emit(wh_tb_rv_asm::store(3'd3, a, p1, 12'd0));
      emit(wh_tb_rv_asm::store(3'd3, a, p0, 12'd8));
    end
    t  = free_except(a, p0, p1);
    s0 = free_except(t, p0, p1);
    s1 = free_except(t, s0, p1);
    emit(wh_tb_rv_asm::lui(t, 20'd1));
    emit(wh_tb_rv_asm::add(t, t, X_ALIAS));  // page 1 of the window
    li32(code, s0, 32'(vm.asid[0]));
    li32(code, s1, 32'(vm.asid[1]));
    case (urange(
        0, 3
    ))
      0: emit(wh_tb_rv_asm::sfence_vma(5'd0, 5'd0));
      1: begin
        emit(wh_tb_rv_asm::sfence_vma(X_ALIAS, 5'd0));
        emit(wh_tb_rv_asm::sfence_vma(t, 5'd0));
      end
      2: begin
        emit(wh_tb_rv_asm::sfence_vma(X_ALIAS, s0));
        emit(wh_tb_rv_asm::sfence_vma(t, s0));
        emit(wh_tb_rv_asm::sfence_vma(X_ALIAS, s1));
        emit(wh_tb_rv_asm::sfence_vma(t, s1));
      end
      default: begin
        emit(wh_tb_rv_asm::sfence_vma(5'd0, s0));
        emit(wh_tb_rv_asm::sfence_vma(5'd0, s1));
      end
    endcase
  endfunction

  protected function void gen_fault();
    bit [4:0]  t;
    bit [4:0]  r;
    bit [11:0] imm;
    int unsigned k;
    t = free_except(X_RA);
    r = free_except(t);
    imm = mem_off(8, 0, 4095);
    case (urange(
        0, 3
    ))
      0: begin  // load or store to the read-only, invalid or U-inverted page
        k = urange(2, 4);
        emit(wh_tb_rv_asm::lui(t, 20'(k)));
        emit(wh_tb_rv_asm::add(t, t, X_ALIAS));
        if (chance(50)) emit(wh_tb_rv_asm::load(3'd3, r, t, imm));
        else emit(wh_tb_rv_asm::store(3'd3, t, r, imm));
      end
      1: begin  // non-canonical address
        emit(wh_tb_rv_asm::addi(t, 5'd0, 12'd1));
        emit(wh_tb_rv_asm::slli(t, t, 6'(urange(39, 62))));
        emit(wh_tb_rv_asm::add(t, t, X_BASE));
        if (chance(50)) emit(wh_tb_rv_asm::load(3'd3, r, t, imm));
        else emit(wh_tb_rv_asm::store(3'd3, t, r, imm));
      end
      2: begin  // jump to a non-canonical address
        emit(wh_tb_rv_asm::addi(t, 5'd0, 12'd1));
        emit(wh_tb_rv_asm::slli(t, t, 6'(urange(39, 62))));
        emit(wh_tb_rv_asm::jalr(X_RA, t, 12'd0));
      end
      default: begin  // jump to the non-executable or the invalid alias page
        emit(wh_tb_rv_asm::lui(t, chance(50) ? 20'd0 : 20'd3));
        emit(wh_tb_rv_asm::add(t, t, X_ALIAS));
        emit(wh_tb_rv_asm::jalr(X_RA, t, 12'd0));
      end
    endcase
  endfunction

  function void print();
    super.print();
    if (priv == 2'd3) begin
      $display("tb: random stream in M-mode, translation off");
      return;
    end
    $display("tb: random stream in %s-mode: medeleg 0x%0h mideleg 0x%0h mstatus 0x%0h",
             priv == 2'd1 ? "S" : "U", medeleg, mideleg, mstatus);
    vm.print();
  endfunction
endclass
