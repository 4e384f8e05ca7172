// wh_tb_rand_flow: control-flow segments of the random stream, so that the branch
// predictors, the return stack, the FTQ, the MOP pointer table and the recovery paths
// are trained and then mispredicted:
// - loops with bounded trip counts (2..12 outer, 2..6 inner, nested two deep, counters
//   in x4 and x24), a backward conditional branch as the latch and, at random, a
//   data-dependent early exit;
// - calls (jal x1) to six functions (each may call the later ones, so calls nest six
//   deep) and to a recursive function whose depth 1..24 is set in x25 at the call
//   site, which overflows the 16-entry return stack; every function saves x1 on the
//   call stack (x3) and returns through it (jalr or c.jr);
// - computed jumps into a table of four 16-byte blocks selected by two bits of a loop
//   counter or of a data register, so the target changes between executions; as an
//   indirect call, each block returns through x1.
// The functions are generated before the stream (placed between the prologue and the
// stream, which the prologue jumps to), the later ones first, so that the cost of each
// call is known where it is generated: a loop's trip count and a recursion's depth are
// cut, or the segment is refused, where the cost would pass the bound (wh_tb_rand_stream).
// Segment kinds of all the generator classes are numbered here; each class handles its
// own in gen_seg() and passes the others to its parent.
class wh_tb_rand_flow extends wh_tb_rand_stream;
  localparam int SEG_LOOP = 0;
  localparam int SEG_CALL = 1;
  localparam int SEG_INDIRECT = 2;
  localparam int SEG_PAIR = 3;
  localparam int SEG_ALIAS = 4;
  localparam int SEG_ORDER = 5;
  localparam int SEG_CONFLICT = 6;
  localparam int SEG_ATOMIC = 7;
  localparam int SEG_SMC = 8;
  localparam int SEG_SATP = 9;
  localparam int SEG_PTE = 10;
  localparam int SEG_FAULT = 11;
  localparam int SEG_SOFT_IRQ = 12;
  localparam int NUM_SEG = 13;
  localparam int NUM_FN = 6;
  localparam int MAX_DEPTH = 24;

  bit               structured;   // segments on (else the plain stream of the base class)
  int unsigned      seg_pct;      // chance that a slot holds a segment
  int unsigned      seg_pct_loop; // the same inside a loop body
  int unsigned      w_seg[NUM_SEG];
  int unsigned      n_seg[NUM_SEG];  // segments generated, by kind
  protected int     loop_depth;
  protected bit     inner_done;   // the current outer body already holds an inner loop
  protected int     cur_fn;       // function being generated (-1: none, NUM_FN: recursive)
  protected int     fn_label[NUM_FN];
  protected int     rec_label;
  protected longint fn_cost[NUM_FN];  // estimated cost of one call, callees included
  protected longint rec_level_cost;   // the same for one level of the recursive function

  function new();
    super.new();
    structured = 1'b1;
  endfunction

  protected virtual function void pick_weights();
    super.pick_weights();
    foreach (w_seg[i]) begin
      w_seg[i] = 0;
      n_seg[i] = 0;
    end
    seg_pct = structured ? urange(15, 35) : 0;
    seg_pct_loop = structured ? urange(30, 60) : 0;
    w_seg[SEG_LOOP] = urange(4, 10);
    w_seg[SEG_CALL] = urange(2, 6);
    w_seg[SEG_INDIRECT] = urange(1, 4);
    loop_depth = 0;
    inner_done = 1'b0;
    cur_fn = -1;
    foreach (fn_label[i]) fn_label[i] = code.new_label();
    rec_label = code.new_label();
  endfunction

  protected virtual function void gen_slot();
    int unsigned pct;
    pct = loop_depth > 0 ? seg_pct_loop : seg_pct;
    if (structured && segment_allowed() && chance(pct)) gen_segment();
    else gen_basic();
  endfunction

  protected function void gen_segment();
    int unsigned total;
    int unsigned pick;
    int          k;
    total = 0;
    foreach (w_seg[i]) total += w_seg[i];
    if (total == 0) begin
      gen_basic();
      return;
    end
    pick = urange(0, total - 1);
    k = 0;
    while (pick >= w_seg[k]) begin
      pick -= w_seg[k];
      k++;
    end
    if (gen_seg(k)) n_seg[k]++;
    last_rd = 5'd0;
  endfunction

  // Generates a segment of kind k; returns 0 (after a basic instruction) when the kind
  // cannot be generated here.
  protected virtual function bit gen_seg(int k);
    case (k)
      SEG_LOOP: return gen_loop();
      SEG_CALL: return gen_call();
      SEG_INDIRECT: begin
        gen_indirect();
        return 1'b1;
      end
      default: begin
        gen_basic();
        return 1'b0;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Loops
  // ---------------------------------------------------------------------------
  protected function bit gen_loop();
    bit [4:0] c;
    bit [4:0] r;
    bit [4:0] t;
    int       top;
    int       exit_l;
    int       n;
    int       trips;
    longint   body;
    longint   left;
    bit       outer_inner_done;
    if (cur_fn >= 0 || loop_depth >= 2 || (loop_depth == 1 && inner_done)) begin
      gen_basic();
      return 1'b0;
    end
    trips = int'(urange(2, loop_depth == 0 ? 12 : 6));
    n = int'(urange(3, loop_depth == 0 ? 14 : 8));
    // Fewer trips where the body's slots and the latch would pass the bound; no loop
    // where two would
    body = longint'(n * SLOT_COST + 3);
    left = room();
    if (dyn_mult * body * 2 > left) begin
      gen_basic();
      return 1'b0;
    end
    if (dyn_mult * body * trips > left) trips = int'(left / (dyn_mult * body));
    c = loop_depth == 0 ? X_LOOP0 : X_LOOP1;
    emit(wh_tb_rv_asm::addi(c, 5'd0, 12'(trips)));
    account();
    dyn_mult *= trips;
    top = code.here();
    exit_l = code.new_label();
    if (loop_depth == 1) inner_done = 1'b1;
    outer_inner_done = inner_done;
    if (loop_depth == 0) inner_done = 1'b0;
    loop_depth++;
    gen_region(n);
    if (chance(35)) begin
      // Data-dependent exit: leave when some bits of a data register are zero.
      r = any_free();
      t = free_except(r);
      emit(wh_tb_rv_asm::andi(t, r, 12'(urange(1, 15))));
      void'(code.emit(
          wh_tb_rv_asm::b_type(3'd0, t, 5'd0, 13'd0), 4, wh_tb_rand_code::FIX_BRANCH, exit_l
      ));
    end
    emit(wh_tb_rv_asm::addi(c, c, -12'sd1));
    if (chance(50)) begin
      void'(code.emit(wh_tb_rv_asm::b_type(3'd1, c, 5'd0, 13'd0), 4, wh_tb_rand_code::FIX_BRANCH,
                      top));  // bne c, x0
    end else begin
      void'(code.emit(wh_tb_rv_asm::b_type(3'd4, 5'd0, c, 13'd0), 4, wh_tb_rand_code::FIX_BRANCH,
                      top));  // blt x0, c
    end
    account();
    dyn_mult /= longint'(trips);
    code.place(exit_l);
    loop_depth--;
    if (loop_depth == 0) inner_done = 1'b0;
    else inner_done = outer_inner_done;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Calls and functions
  // ---------------------------------------------------------------------------
  // A call to a function whose cost fits the bound, or to the recursive function with a
  // depth cut to fit it.
  protected function bit gen_call();
    int k;
    int d;
    if (cur_fn == NUM_FN - 1) begin
      gen_basic();
      return 1'b0;
    end
    if (cur_fn < 0 && chance(30)) begin
      d = int'(urange(1, MAX_DEPTH));
      while (d > 0 && !fits((longint'(d) + 1) * rec_level_cost + 2)) d--;
      if (d > 0) begin
        emit(wh_tb_rv_asm::addi(X_DEPTH, 5'd0, 12'(d)));
        void'(code.emit(wh_tb_rv_asm::jal(X_RA, 21'd0), 4, wh_tb_rand_code::FIX_JAL, rec_label));
        add_cost((longint'(d) + 1) * rec_level_cost);
        return 1'b1;
      end
    end
    k = int'(urange(cur_fn < 0 ? 0 : (cur_fn >= NUM_FN ? 0 : cur_fn + 1), NUM_FN - 1));
    if (!fits(fn_cost[k] + 1)) begin
      gen_basic();
      return 1'b0;
    end
    void'(code.emit(wh_tb_rv_asm::jal(X_RA, 21'd0), 4, wh_tb_rand_code::FIX_JAL, fn_label[k]));
    add_cost(fn_cost[k]);
    return 1'b1;
  endfunction

  protected function void fn_enter();
    emit(wh_tb_rv_asm::addi(X_STACK, X_STACK, -12'sd16));
    emit(wh_tb_rv_asm::store(3'd3, X_STACK, X_RA, 12'd8));
  endfunction

  protected function void fn_return();
    emit(wh_tb_rv_asm::load(3'd3, X_RA, X_STACK, 12'd8));
    emit(wh_tb_rv_asm::addi(X_STACK, X_STACK, 12'd16));
    if (chance(50)) void'(code.emit16(wh_tb_rv_asm::c_jr(X_RA)));
    else emit(wh_tb_rv_asm::jalr(5'd0, X_RA, 12'd0));
  endfunction

  // The functions and the recursive function, after a jump from the prologue to the
  // stream; the last function first (each calls only later ones, the recursive function
  // any), each one's cost counted from its code with dyn_mult 1.
  protected virtual function void gen_functions();
    int skip;
    super.gen_functions();
    void'(code.emit(wh_tb_rv_asm::jal(5'd0, 21'd0), 4, wh_tb_rand_code::FIX_JAL, stream_label));
    dyn_off = 1'b1;
    for (int k = NUM_FN - 1; k >= 0; k--) begin
      cur_fn = k;
      code.place(fn_label[k]);
      dyn_items = code.size();
      dyn_est = 0;
      fn_enter();
      gen_region(int'(urange(2, 9)));
      fn_return();
      account();
      fn_cost[k] = dyn_est;
    end
    cur_fn = NUM_FN;
    code.place(rec_label);
    dyn_items = code.size();
    dyn_est = 0;
    fn_enter();
    skip = code.new_label();
    void'(code.emit(
        wh_tb_rv_asm::b_type(3'd0, X_DEPTH, 5'd0, 13'd0), 4, wh_tb_rand_code::FIX_BRANCH, skip
    ));
    emit(wh_tb_rv_asm::addi(X_DEPTH, X_DEPTH, -12'sd1));
    void'(code.emit(wh_tb_rv_asm::jal(X_RA, 21'd0), 4, wh_tb_rand_code::FIX_JAL, rec_label));
    code.place(skip);
    gen_region(int'(urange(1, 4)));
    fn_return();
    account();
    rec_level_cost = dyn_est;
    cur_fn = -1;
    dyn_off = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Computed jumps and indirect calls
  // ---------------------------------------------------------------------------
  protected function void gen_indirect();
    bit [4:0] sel;
    bit [4:0] t;
    bit [4:0] u;
    bit       is_call;
    int       a;
    int       tbl;
    int       join_l;
    sel = loop_depth > 0 && chance(50) ? (loop_depth == 1 ? X_LOOP0 : X_LOOP1) : any_free();
    t = free_except(sel, X_RA);
    u = free_except(sel, t, X_RA);
    is_call = chance(35);
    tbl = code.new_label();
    join_l = code.new_label();
    emit(wh_tb_rv_asm::andi(t, sel, 12'd3));
    emit(wh_tb_rv_asm::slli(t, t, 6'd4));
    a = code.emit(wh_tb_rv_asm::auipc(u, 20'd0), 4, wh_tb_rand_code::FIX_PCREL_HI, tbl);
    emit(wh_tb_rv_asm::add(u, u, t));
    void'(code.emit(
        wh_tb_rv_asm::jalr(
            is_call ? X_RA : 5'd0, u, 12'd0
        ),
        4,
        wh_tb_rand_code::FIX_PCREL_LO_I,
        tbl,
        a
    ));
    if (is_call)
      void'(code.emit(wh_tb_rv_asm::jal(5'd0, 21'd0), 4, wh_tb_rand_code::FIX_JAL, join_l));
    code.place(tbl);
    for (int b = 0; b < 4; b++) begin
      for (int i = 0; i < 3; i++) begin
        if (chance(50)) gen_alu(free_except(X_RA), rs_any(), any_free());
        else gen_alu_imm(free_except(X_RA), rs_any());
        set_last_rd();
      end
      if (is_call) emit(wh_tb_rv_asm::jalr(5'd0, X_RA, 12'd0));
      else void'(code.emit(wh_tb_rv_asm::jal(5'd0, 21'd0), 4, wh_tb_rand_code::FIX_JAL, join_l));
    end
    code.place(join_l);
  endfunction

  function void print();
    string s;
    string names[NUM_SEG] = '{"loop", "call", "indirect", "pair", "alias", "order", "conflict",
                              "atomic", "smc", "satp", "pte", "fault", "soft_irq"};
    super.print();
    s = "";
    foreach (n_seg[i]) s = {s, $sformatf(" %s %0d/%0d", names[i], w_seg[i], n_seg[i])};
    $display("tb: random segments (weight/generated), %0d%% of slots (%0d%% in loops):%s", seg_pct,
             seg_pct_loop, s);
  endfunction
endclass
