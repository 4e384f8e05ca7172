// wh_tb_rand_memory: dependence and memory segments of the random stream.
// - pair: a candidate head (single-cycle ALU instruction, or an addi base for a store
//   tail), 0..6 instructions, then a tail of each kind of the macro-op scheme (ALU,
//   store through the head's result, conditional branch on it); the head's source is
//   at random a load just before it, so that a load miss replays the pair; the gap
//   sometimes holds a consumer of the head, a store and a load, or a second producer
//   (refusal conditions). Inside loops the same pairs repeat from trained pointers.
// - alias: a store, 0..12 instructions, then a load of the same, a contained, a
//   containing (partial-overlap) or a neighbouring address, through the same or
//   another base register (x8, x2, and x28, which under translation is a second
//   virtual page mapped to the same physical page).
// - order: a store whose base comes from a divide or multiply and a younger load of the
//   same address that can execute first: an ordering violation, and inside a loop the
//   store-set predictor trained by it. With +rand_mwhctl=1 (read by the constructor) and
//   the stream in M mode, half of these segments start with a write of mwhctl whose
//   STORE_SET_EN is bit 0 of the loop counter (every other bit at its reset value), so
//   that a loop trains the predictor in one iteration and disables it in the next right
//   in front of the trained load.
// - conflict: loads and stores to one set of the D-cache in up to 16 pages (x23), more
//   lines than any configuration has ways, so dirty lines are evicted.
// - atomic: LR then SC to the same doubleword with at most three ALU instructions
//   between (the SC must succeed unless a trap intervenes), a second SC with no LR
//   (must fail), and AMOs of every kind, width and ordering bits.
// - smc: an instruction of the stream is rewritten by a store (with the loop counter in
//   its immediate inside loops), fence.i, then executed, followed at random by a
//   consumer of its result (a pair whose head was rewritten).
class wh_tb_rand_memory extends wh_tb_rand_flow;
  localparam bit [4:0] AMO_F5[9] = '{
      5'b00001,
      5'b00000,
      5'b00100,
      5'b01100,
      5'b01000,
      5'b10000,
      5'b10100,
      5'b11000,
      5'b11100
  };

  int unsigned conflict_line;  // line index within a page of the conflict set
  bit          mwhctl_writes;  // +rand_mwhctl=1: writes of mwhctl in the order segments

  function new();
    int v;
    super.new();
    mwhctl_writes = $value$plusargs("rand_mwhctl=%d", v) && v != 0;
  endfunction

  protected virtual function void pick_weights();
    super.pick_weights();
    w_seg[SEG_PAIR] = urange(6, 14);
    w_seg[SEG_ALIAS] = urange(2, 6);
    w_seg[SEG_ORDER] = urange(1, 4);
    w_seg[SEG_CONFLICT] = urange(1, 4);
    w_seg[SEG_ATOMIC] = urange(1, 4);
    w_seg[SEG_SMC] = urange(0, 2);
    conflict_line = urange(0, 63);
  endfunction

  protected virtual function bit gen_seg(int k);
    case (k)
      SEG_PAIR: gen_pair();
      SEG_ALIAS: gen_alias();
      SEG_ORDER: gen_order();
      SEG_CONFLICT: gen_conflict();
      SEG_ATOMIC: gen_atomic();
      SEG_SMC: begin
        // its fence.i only where the cost fits the bound
        if (!fits(COST_FENCE_I)) begin
          gen_basic();
          return 1'b0;
        end
        gen_smc();
      end
      default: return super.gen_seg(k);
    endcase
    return 1'b1;
  endfunction

  // A base able to reach data_off (0..0x1FFF) with a 12-bit offset: x8 reaches 0..0xFFF,
  // x2 0x1000..0x1FFF, x28 (x8's alias) 0..0xFFF.
  protected function void reach(int unsigned data_off, output bit [4:0] base,
                                output bit [11:0] imm);
    if (data_off >= 32'h1000) begin
      base = X_SP;
      imm  = 12'(data_off - 32'h1800);
    end else begin
      base = chance(30) ? X_ALIAS : X_BASE;
      imm  = 12'(data_off - 32'h800);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Pairs
  // ---------------------------------------------------------------------------
  protected function void gen_pair();
    int unsigned kind;
    bit [4:0]    h;
    bit [4:0]    src;
    bit [4:0]    x;
    bit [4:0]    t;
    bit [4:0]    base;
    bit [11:0]   imm;
    int unsigned gap;
    bit          from_load;
    kind = urange(0, 2);  // 0 ALU, 1 store, 2 branch
    h = any_free();
    x = free_except(h);
    from_load = chance(40);
    src = any_free();
    if (from_load) begin
      src = free_except(h);
      reach(urange(0, 1023) * 8, base, imm);
      emit(wh_tb_rv_asm::load(chance(50) ? 3'd3 : 3'd2, src, base, imm));
    end
    if (kind == 1) begin
      // Store tail: the head computes the address; from a load, through an andi mask.
      if (from_load) begin
        emit(wh_tb_rv_asm::andi(src, src, 12'h7F8));
        emit(wh_tb_rv_asm::add(h, X_BASE, src));
      end else begin
        emit(wh_tb_rv_asm::addi(h, chance(50) ? X_BASE : X_SP, 12'(urange(0, 127) * 8) - 12'd512));
      end
    end else begin
      case (urange(
          0, 4
      ))
        0: gen_alu(h, src, any_free());
        1: gen_alu_imm(h, src);
        2: emit(wh_tb_rv_asm::lui(h, 20'($urandom())));
        3: emit({16'd0, wh_tb_rv_asm::c_mv(h, src == 5'd0 ? x : src)}, 2);
        default: emit(wh_tb_rv_asm::addi(h, src, 12'($urandom())));
      endcase
    end
    gap = urange(0, 6);
    for (int i = 0; i < int'(gap); i++) begin
      t = free_except(h, x);
      case (urange(
          0, 9
      ))
        0: gen_alu(t, h, any_free());  // a consumer of the head between
        1: emit(wh_tb_rv_asm::store(3'd3, X_BASE, t, mem_off(8, 0, 4095)));
        2: emit(wh_tb_rv_asm::load(3'd3, t, X_SP, mem_off(8, 0, 4095)));
        3: gen_alu(x, any_free(), any_free());  // a second producer the tail reads
        default: gen_alu(t, free_except(h), any_free());
      endcase
    end
    case (kind)
      0: begin
        if (chance(50)) gen_alu(free_except(h), h, x);
        else gen_alu_imm(free_except(h), h);
      end
      1: begin
        imm = 12'(urange(0, 63) * 8) - 12'd256;
        emit(wh_tb_rv_asm::store(3'(urange(0, 3)), h, x, imm & ~12'(7)));
      end
      default: begin
        void'(code.emit(
            wh_tb_rv_asm::b_type(
                chance(50) ? 3'd0 : 3'd1, h, x, 13'd0
            ),
            4,
            wh_tb_rand_code::FIX_BRANCH,
            fwd_label(
                1'b1)
        ));
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Store-to-load aliasing and ordering
  // ---------------------------------------------------------------------------
  protected function void gen_alias();
    int unsigned s_size;
    int unsigned l_size;
    int unsigned s_off;
    int unsigned l_off;
    bit [2:0]    l_f3;
    bit [4:0]    base;
    bit [11:0]   imm;
    int unsigned n;
    s_size = 1 << urange(0, 3);
    s_off = urange(0, 1023) * 8 + (urange(0, 7) & ~(s_size - 1));
    case (urange(
        0, 4
    ))
      0: begin  // the same bytes
        l_size = s_size;
        l_off  = s_off;
      end
      1: begin  // a part of the stored bytes
        l_size = 1 << urange(0, $clog2(s_size));
        l_off  = s_off + (urange(0, s_size - 1) & ~(l_size - 1));
      end
      2: begin  // a larger load covering the store: partial overlap
        l_size = 1 << urange(0, 3);
        if (l_size < s_size) l_size = s_size;
        l_off = s_off & ~(l_size - 1);
      end
      3: begin  // the neighbouring bytes of the same doubleword or line
        l_size = s_size;
        l_off  = (s_off + (chance(50) ? s_size : 64)) & 32'h1FF8;
      end
      default: begin  // the same address of the other data page (4 KiB apart)
        l_size = s_size;
        l_off  = s_off ^ 32'h1000;
      end
    endcase
    reach(s_off, base, imm);
    emit(wh_tb_rv_asm::store(3'($clog2(s_size)), base, any_free(), imm));
    n = urange(0, 12);
    for (int i = 0; i < int'(n); i++) gen_basic_plain();
    reach(l_off, base, imm);
    l_f3 = 3'($clog2(l_size));
    if (l_size < 8 && chance(50)) l_f3[2] = 1'b1;  // unsigned
    emit(wh_tb_rv_asm::load(l_f3, any_free(), base, imm));
  endfunction

  // An instruction without control transfer or trap (fillers between a store and load).
  protected function void gen_basic_plain();
    bit [4:0] rd;
    rd = rd_any();
    case (urange(
        0, 5
    ))
      0, 1: gen_alu(rd, rs_any(), any_free());
      2: gen_alu_imm(rd, rs_any());
      3: gen_load(rd);
      4: gen_store(any_free());
      default: emit(wh_tb_rv_asm::r_type(7'h33, 3'd0, 7'd1, rd, rs_any(), any_free()));  // mul
    endcase
    set_last_rd();
  endfunction

  protected function void gen_order();
    bit [4:0]    q;
    bit [4:0]    p;
    bit [4:0]    v;
    bit [4:0]    base;
    bit [11:0]   imm;
    int unsigned s_size;
    int unsigned off;
    bit [2:0]    l_f3;
    q = any_free();
    p = free_except(q);
    v = free_except(q, p);
    if (mwhctl_writes && priv == 2'd3 && chance(50)) begin
      // mwhctl = 0x1B | (counter & 1) << 2 (0x1B: STORE_SET_EN clear, the rest at reset)
      emit(wh_tb_rv_asm::andi(q, loop_depth == 2 ? X_LOOP1 : X_LOOP0, 12'd1));
      emit(wh_tb_rv_asm::slli(q, q, 6'd2));
      emit(wh_tb_rv_asm::addi(q, q, 12'h01B));
      emit(wh_tb_rv_asm::csr(3'd1, 5'd0, 12'h7C0, q));  // csrw mwhctl, q
    end
    // A late store address: p = x8 + (q & 0), q from a divide or multiply.
    if (chance(50))
      emit(wh_tb_rv_asm::r_type(7'h33, 3'(urange(4, 7)), 7'd1, q, any_free(), any_free()));
    else emit(wh_tb_rv_asm::r_type(7'h33, 3'd0, 7'd1, q, any_free(), any_free()));
    emit(wh_tb_rv_asm::andi(q, q, 12'd0));
    emit(wh_tb_rv_asm::add(p, X_BASE, q));
    s_size = 1 << urange(0, 3);
    off = urange(0, 511) * 8;
    emit(wh_tb_rv_asm::store(3'($clog2(s_size)), p, v, 12'(off) - 12'h800));
    for (int i = int'(urange(0, 2)); i > 0; i--) gen_alu(free_except(p, v), rs_any(), any_free());
    l_f3 = 3'(urange(0, 3));
    reach(off + (urange(0, 7) & ~((1 << l_f3) - 1)), base, imm);
    emit(wh_tb_rv_asm::load(l_f3, any_free(), base, imm));
  endfunction

  // ---------------------------------------------------------------------------
  // Set conflicts
  // ---------------------------------------------------------------------------
  protected function void gen_conflict();
    bit [4:0]  t;
    bit [11:0] imm;
    int        n;
    n = int'(urange(2, 6));
    for (int i = 0; i < n; i++) begin
      t = any_free();
      emit(wh_tb_rv_asm::lui(t, 20'(urange(0, CONFLICT_PAGES - 1))));
      emit(wh_tb_rv_asm::add(t, t, X_CONFLICT));
      imm = 12'(conflict_line * 64 + (urange(0, 7) * 8)) - 12'h800;
      if (chance(50)) emit(wh_tb_rv_asm::store(3'd3, t, free_except(t), imm));
      else emit(wh_tb_rv_asm::load(3'd3, free_except(t), t, imm));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // LR/SC and AMOs
  // ---------------------------------------------------------------------------
  protected function void gen_atomic();
    bit [4:0] p;
    bit [4:0] r;
    bit [2:0] f3;
    int unsigned off;
    p = any_free();
    f3 = chance(50) ? 3'd3 : 3'd2;
    off = urange(0, 511) * 8 + (f3 == 3'd2 && chance(50) ? 4 : 0);
    emit(wh_tb_rv_asm::addi(p, X_BASE, 12'(off) - 12'h800));
    if (chance(50)) begin
      r = free_except(p);
      emit(wh_tb_rv_asm::amo(5'b00010, 1'(urange(0, 1)), 1'(urange(0, 1)), f3, r, p, 5'd0));
      for (int i = int'(urange(0, 3)); i > 0; i--) gen_alu(free_except(p), rs_any(), any_free());
      emit(wh_tb_rv_asm::amo(
           5'b00011, 1'(urange(0, 1)), 1'(urange(0, 1)), f3, free_except(p), p, any_free()));
      if (chance(30)) begin
        // No LR since the last SC: this one fails.
        emit(wh_tb_rv_asm::amo(5'b00011, 1'b0, 1'b0, f3, free_except(p), p, any_free()));
      end
    end else begin
      for (int i = int'(urange(1, 3)); i > 0; i--) begin
        emit(wh_tb_rv_asm::amo(
             AMO_F5[urange(
                 0, 8
             )],
             1'(urange(
                 0, 1
             )),
             1'(urange(
                 0, 1
             )),
             f3,
             free_except(
                 p
             ),
             p,
             any_free()
             ));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Code rewritten in the stream
  // ---------------------------------------------------------------------------
  protected function void gen_smc();
    bit [4:0]  r;
    bit [4:0]  t;
    bit [4:0]  u;
    bit [31:0] enc;
    int        patch;
    int        a;
    r = any_free();
    t = free_except(r);
    u = free_except(r, t);
    enc = wh_tb_rv_asm::addi(r, chance(50) ? 5'd0 : r, 12'($urandom()));
    emit(wh_tb_rv_asm::lui(t, 20'((enc + 32'h800) >> 12)));
    emit(wh_tb_rv_asm::addi(t, t, enc[11:0]));
    if (loop_depth > 0) begin
      // A different immediate in every iteration.
      emit(wh_tb_rv_asm::slli(u, loop_depth == 1 ? X_LOOP0 : X_LOOP1, 6'd20));
      emit(wh_tb_rv_asm::add(t, t, u));
    end
    patch = code.new_label();
    a = code.emit(wh_tb_rv_asm::auipc(u, 20'd0), 4, wh_tb_rand_code::FIX_PCREL_HI, patch);
    void'(code.emit(
        wh_tb_rv_asm::store(3'd2, u, t, 12'd0), 4, wh_tb_rand_code::FIX_PCREL_LO_S, patch, a
    ));
    emit(wh_tb_rv_asm::fence_i());
    add_cost(COST_FENCE_I);
    for (int i = int'(urange(0, 2)); i > 0; i--) gen_alu(free_except(r), rs_any(), any_free());
    code.align_to(4);
    code.place(patch);
    emit(wh_tb_rv_asm::addi(r, 5'd0, 12'($urandom())));  // as loaded: replaced before use
    if (chance(60)) gen_alu(free_except(r), r, any_free());
  endfunction
endclass
