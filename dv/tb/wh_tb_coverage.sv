// wh_tb_coverage: covergroups sampled from the commit trace alone.
// - cg_pair: candidate pairs in the retired stream as the specification's macro-op
//   scheme defines them: a tail (ALU, store through its base, conditional branch)
//   whose nearest older producer within the 8-instruction scope is a head (single-cycle
//   ALU with a destination) not already taken by an earlier tail; by tail kind, distance
//   (1..7), the refusal condition that lies between them (serializing instruction, a
//   store and a later load, more than one taken transfer, an indirect jump, the cycle
//   heuristic: the head has a consumer between and the tail reads a value produced
//   between), and whether head and tail retired in different trace cycles.
// - cg_trap: trap causes (exceptions, interrupts, debug entry), entered privilege; also
//   counted: a step entry in the trace record of the stepped instruction (it retired in
//   the commit cycle of its step entry).
// - cg_irq_pair: an interrupt taken after a candidate head whose tail (read from the
//   model's memory at the interrupt's epc onward, straight-line, M-mode only) is still
//   to come: the interrupt between head and tail, by kind and distance.
// - cg_fault_pair: a load or store fault (access, page, misaligned) on a candidate tail
//   whose head has retired (the head is in the window, the faulting instruction read
//   from the model's memory at epc): by tail kind and distance.
// - cg_retire: instructions retired per cycle.
// - wh_tb_cov_mem: store-to-load aliasing, atomics, privilege and translation.
// - wh_tb_cov_fp: candidate FP pairs by head and tail class, FP flags seen accrued.
// Not visible on the trace and so not covered here: whether the core formed a pair
// (the trace shows each instruction as its own slot), refusals by last-arriving-operand
// feedback or MOP pointer state, replays. get_coverage() is not usable in Verilator,
// so the class also keeps its own counts, printed by report().
class wh_tb_coverage;
  localparam int NUM_KINDS = 3;  // tail kind: 0 ALU, 1 store, 2 branch
  localparam int NUM_CONDS = 6;  // 0 none, 1 serializing, 2 store+load, 3 two taken,
                                 // 4 indirect jump, 5 cycle heuristic
  localparam int SCOPE = 8;

  wh_model model;

  // Sampled values
  bit [1:0] pair_kind;
  bit [2:0] pair_distance;
  bit [2:0] pair_cond;
  bit pair_split;
  int trap_code;
  bit trap_irq;
  bit trap_dbg;
  int trap_priv;
  bit [1:0] irq_pair_kind;
  bit [2:0] irq_pair_distance;
  bit [1:0] fault_pair_kind;
  bit [2:0] fault_pair_distance;
  int retire_n;
  wh_tb_cov_mem mem_cov;
  wh_tb_cov_fp fp_cov;

  // Own counts
  longint unsigned pair_hits[NUM_KINDS][SCOPE];
  longint unsigned cond_hits[NUM_KINDS][NUM_CONDS];
  longint unsigned split_hits;
  longint unsigned step_same_cycle_hits;
  longint unsigned irq_pair_hits[NUM_KINDS][SCOPE];
  longint unsigned fault_pair_hits[NUM_KINDS][SCOPE];
  longint unsigned retire_hits[5];
  longint unsigned trap_hits[string];

  // Window of the last SCOPE-1 retired instructions
  protected bit [63:0]      win_pc[$];
  protected wh_tb_insn_info win_info[$];
  protected longint unsigned win_cycle[$];
  protected bit             win_claimed[$];
  protected bit             win_taken[$];

  covergroup cg_pair;
    cp_kind: coverpoint pair_kind {bins alu = {0}; bins store = {1}; bins branch = {2};}
    cp_distance: coverpoint pair_distance {bins d[] = {[1 : 7]};}
    cp_cond: coverpoint pair_cond {
      bins none = {0};
      bins serializing = {1};
      bins store_load = {2};
      bins two_taken = {3};
      bins indirect = {4};
      bins cycle = {5};
    }
    cp_split: coverpoint pair_split;
    x_kind_distance: cross cp_kind, cp_distance;
    x_kind_cond: cross cp_kind, cp_cond;
  endgroup

  covergroup cg_trap;
    cp_exc: coverpoint trap_code iff (!trap_irq && !trap_dbg) {
      bins insn_access = {1};
      bins illegal = {2};
      bins breakpoint = {3};
      bins load_misaligned = {4};
      bins load_access = {5};
      bins store_misaligned = {6};
      bins store_access = {7};
      bins ecall_u = {8};
      bins ecall_s = {9};
      bins ecall_m = {11};
      bins insn_page = {12};
      bins load_page = {13};
      bins store_page = {15};
    }
    cp_irq: coverpoint trap_code iff (trap_irq) {
      bins ssi = {1};
      bins msi = {3};
      bins sti = {5};
      bins mti = {7};
      bins sei = {9};
      bins mei = {11};
      bins mbei = {16};
    }
    cp_debug: coverpoint trap_code iff (trap_dbg) {
      bins ebreak = {1}; bins halt = {3}; bins step = {4};
    }
    cp_priv: coverpoint trap_priv {bins u = {0}; bins s = {1}; bins m = {3};}
  endgroup

  covergroup cg_irq_pair;
    cp_kind: coverpoint irq_pair_kind {bins alu = {0}; bins store = {1}; bins branch = {2};}
    cp_distance: coverpoint irq_pair_distance {bins d[] = {[1 : 7]};}
  endgroup

  covergroup cg_fault_pair;
    cp_kind: coverpoint fault_pair_kind {bins alu = {0}; bins store = {1}; bins branch = {2};}
    cp_distance: coverpoint fault_pair_distance {bins d[] = {[1 : 7]};}
  endgroup

  covergroup cg_retire;
    cp_n: coverpoint retire_n {bins n[] = {[1 : 4]};}
  endgroup

  function new(wh_model model_arg);
    model = model_arg;
    cg_pair = new();
    cg_trap = new();
    cg_irq_pair = new();
    cg_fault_pair = new();
    cg_retire = new();
    mem_cov = new();
    fp_cov = new();
    foreach (pair_hits[k, d]) pair_hits[k][d] = 0;
    foreach (cond_hits[k, c]) cond_hits[k][c] = 0;
    foreach (irq_pair_hits[k, d]) irq_pair_hits[k][d] = 0;
    foreach (fault_pair_hits[k, d]) fault_pair_hits[k][d] = 0;
    foreach (retire_hits[i]) retire_hits[i] = 0;
    split_hits = 0;
    step_same_cycle_hits = 0;
    clear_window();
  endfunction

  // The stream restarts (reset, trap): no pair spans it.
  function void clear_window();
    if (fp_cov != null) fp_cov.clear();
    win_pc.delete();
    win_info.delete();
    win_cycle.delete();
    win_claimed.delete();
    win_taken.delete();
  endfunction

  function void sample_cycle(int unsigned n);
    if (n == 0) return;
    retire_n = int'(n);
    retire_hits[n]++;
    cg_retire.sample();
  endfunction

  protected static function int tail_kind(wh_tb_insn_info t);
    case (t.kind)
      wh_tb_insn_info::K_STORE: return 1;
      wh_tb_insn_info::K_BRANCH: return 2;
      default: return 0;
    endcase
  endfunction

  // Refusal condition between window positions h (head) and the new tail t.
  protected function int condition(int h, wh_tb_insn_info t);
    bit store_seen;
    bit store_load;
    bit serial;
    bit indirect;
    bit head_used;
    bit tail_reads_between;
    int taken;
    store_seen = 1'b0;
    store_load = 1'b0;
    serial = 1'b0;
    indirect = 1'b0;
    head_used = 1'b0;
    tail_reads_between = 1'b0;
    taken = win_taken[h] ? 1 : 0;
    for (int j = h + 1; j < win_info.size(); j++) begin
      if (win_info[j].is_serializing()) serial = 1'b1;
      if (win_info[j].kind == wh_tb_insn_info::K_STORE) store_seen = 1'b1;
      if (win_info[j].kind == wh_tb_insn_info::K_LOAD && store_seen) store_load = 1'b1;
      if (win_info[j].is_indirect()) indirect = 1'b1;
      if (win_taken[j]) taken++;
      if (win_info[j].reads(win_info[h].rd)) head_used = 1'b1;
      if (win_info[j].writes_rd() && t.reads(win_info[j].rd)) tail_reads_between = 1'b1;
    end
    if (serial) return 1;
    if (store_load) return 2;
    if (taken > 1) return 3;
    if (indirect) return 4;
    if (head_used && tail_reads_between) return 5;
    return 0;
  endfunction

  // Position of the nearest unclaimed head that t would pair with, or -1.
  protected function int find_head(wh_tb_insn_info t);
    for (int j = win_info.size() - 1; j >= 0; j--) begin
      if (!win_info[j].writes_rd() || !t.is_tail_of(win_info[j].rd)) continue;
      // Nearest producer of this source: a later writer of the same register would be
      // the producer instead.
      if (win_info[j].is_head() && !win_claimed[j]) return j;
      return -1;
    end
    return -1;
  endfunction

  // r: the core's record; m: the model's record of the same instruction (or null).
  function void sample_retire(wh_commit_rec r, longint unsigned cycle, wh_commit_rec m = null);
    wh_tb_insn_info t;
    int             h;
    int             last;
    if (m != null) mem_cov.sample(m, model.hart.csr.satp[63:60]);
    fp_cov.sample(r);
    t = new(r.insn);
    last = win_info.size() - 1;
    if (last >= 0) win_taken[last] = r.pc != win_pc[last] + 64'(win_info[last].len);
    if (t.kind inside {wh_tb_insn_info::K_ALU, wh_tb_insn_info::K_STORE,
                       wh_tb_insn_info::K_BRANCH}) begin
      h = find_head(t);
      if (h >= 0) begin
        win_claimed[h] = 1'b1;
        pair_kind = 2'(tail_kind(t));
        pair_distance = 3'(win_info.size() - h);
        pair_cond = 3'(condition(h, t));
        pair_split = win_cycle[h] != cycle;
        pair_hits[pair_kind][pair_distance]++;
        cond_hits[pair_kind][pair_cond]++;
        if (pair_split) split_hits++;
        cg_pair.sample();
      end
    end
    win_pc.push_back(r.pc);
    win_info.push_back(t);
    win_cycle.push_back(cycle);
    win_claimed.push_back(1'b0);
    win_taken.push_back(1'b0);
    if (win_info.size() > SCOPE - 1) begin
      void'(win_pc.pop_front());
      void'(win_info.pop_front());
      void'(win_cycle.pop_front());
      void'(win_claimed.pop_front());
      void'(win_taken.pop_front());
    end
  endfunction

  // n_retired: the instructions retired in the trap's own trace record (commit cycle)
  function void sample_trap(wh_trap_rec tr, bit [1:0] from_priv, int unsigned n_retired);
    string key;
    if (tr.debug && tr.cause == 64'd4 && n_retired > 0) step_same_cycle_hits++;
    trap_irq = tr.interrupt;
    trap_dbg = tr.debug;
    trap_code = int'(tr.cause[5:0]);
    trap_priv = int'(tr.priv);
    key = tr.debug ? $sformatf("debug entry cause %0d", tr.cause) :
        tr.interrupt ? $sformatf("interrupt %0d", trap_code) :
        $sformatf("exception %0d", tr.cause);
    if (trap_hits.exists(key)) trap_hits[key]++;
    else trap_hits[key] = 1;
    cg_trap.sample();
    if (tr.interrupt && from_priv == 2'd3) sample_irq_pair(tr.epc);
    if (!tr.interrupt && !tr.debug && tr.cause inside {64'd4, 64'd5, 64'd6, 64'd7, 64'd13, 64'd15})
      sample_fault_pair(tr.epc);
    clear_window();
  endfunction

  // An interrupt with the nearest unclaimed head in the window and its tail at or after
  // epc (straight-line code read from the model's memory).
  protected function void sample_irq_pair(bit [63:0] epc);
    wh_tb_insn_info t;
    bit [63:0]      a;
    bit [31:0]      bits;
    int             n;
    for (int j = win_info.size() - 1; j >= 0; j--) begin
      if (!win_info[j].is_head() || win_claimed[j]) continue;
      n = win_info.size() - j;
      a = epc;
      while (n < SCOPE) begin
        if (a >= 64'h0000_0100_0000_0000 || a < 64'h8000_0000) break;
        bits = 32'(model.read_mem(a, 4));
        t = new(bits[1:0] == 2'b11 ? bits : {16'd0, bits[15:0]});
        if (t.is_tail_of(win_info[j].rd)) begin
          irq_pair_kind = 2'(tail_kind(t));
          irq_pair_distance = 3'(n);
          irq_pair_hits[irq_pair_kind][n]++;
          cg_irq_pair.sample();
          return;
        end
        if (t.writes_rd() && t.rd == win_info[j].rd) break;
        if (t.kind inside {wh_tb_insn_info::K_BRANCH, wh_tb_insn_info::K_JAL,
                           wh_tb_insn_info::K_JALR, wh_tb_insn_info::K_SYSTEM})
          break;
        a += 64'(t.len);
        n++;
      end
      return;
    end
  endfunction

  // A fault on the instruction at epc that is the tail of an unclaimed head in the
  // window (code is identity-mapped in every stream of the bench).
  protected function void sample_fault_pair(bit [63:0] epc);
    wh_tb_insn_info t;
    bit [31:0]      bits;
    if (epc < 64'h8000_0000 || epc >= 64'h0000_0100_0000_0000) return;
    bits = 32'(model.read_mem(epc, 4));
    t = new(bits[1:0] == 2'b11 ? bits : {16'd0, bits[15:0]});
    if (!(t.kind inside {wh_tb_insn_info::K_ALU, wh_tb_insn_info::K_STORE,
                         wh_tb_insn_info::K_BRANCH}))
      return;
    for (int j = win_info.size() - 1; j >= 0; j--) begin
      if (!win_info[j].writes_rd() || !t.is_tail_of(win_info[j].rd)) continue;
      if (!win_info[j].is_head() || win_claimed[j]) return;
      fault_pair_kind = 2'(tail_kind(t));
      fault_pair_distance = 3'(win_info.size() - j);
      fault_pair_hits[fault_pair_kind][fault_pair_distance]++;
      cg_fault_pair.sample();
      return;
    end
  endfunction

  function void report();
    string       s;
    int unsigned hit;
    int unsigned all;
    longint unsigned n;
    string       kinds[3] = '{"ALU", "store", "branch"};
    string       conds[6] = '{"none", "serializing", "store+load", "two taken",
                              "indirect", "cycle"};
    hit = 0;
    all = 0;
    for (int k = 0; k < NUM_KINDS; k++) begin
      s = "";
      n = 0;
      for (int d = 1; d < SCOPE; d++) begin
        s = {s, $sformatf(" %0d:%0d", d, pair_hits[k][d])};
        all++;
        if (pair_hits[k][d] != 0) hit++;
        n += pair_hits[k][d];
      end
      $display("tb: coverage: candidate pairs, %s tail, by distance:%s", kinds[k], s);
      s = "";
      for (int c = 0; c < NUM_CONDS; c++) s = {s, $sformatf(" %s:%0d", conds[c], cond_hits[k][c])};
      $display("tb: coverage:   refusal conditions between head and tail:%s", s);
    end
    $display(
        "tb: coverage: %0d of %0d kind x distance bins hit; %0d pairs split across trace cycles",
        hit, all, split_hits);
    s = "";
    for (int k = 0; k < NUM_KINDS; k++) begin
      for (int d = 1; d < SCOPE; d++) begin
        if (irq_pair_hits[k][d] != 0)
          s = {s, $sformatf(" %s/%0d:%0d", kinds[k], d, irq_pair_hits[k][d])};
      end
    end
    $display("tb: coverage: interrupt between a candidate head and its tail:%s",
             s == "" ? " none" : s);
    s = "";
    for (int k = 0; k < NUM_KINDS; k++) begin
      for (int d = 1; d < SCOPE; d++) begin
        if (fault_pair_hits[k][d] != 0)
          s = {s, $sformatf(" %s/%0d:%0d", kinds[k], d, fault_pair_hits[k][d])};
      end
    end
    $display("tb: coverage: load or store fault on a candidate tail after its head:%s",
             s == "" ? " none" : s);
    mem_cov.report();
    fp_cov.report();
    s = "";
    for (int i = 1; i <= 4; i++) s = {s, $sformatf(" %0d:%0d", i, retire_hits[i])};
    $display("tb: coverage: cycles by instructions retired:%s", s);
    s = "";
    foreach (trap_hits[key]) s = {s, $sformatf(" [%s]:%0d", key, trap_hits[key])};
    $display("tb: coverage: traps:%s", s == "" ? " none" : s);
    export_points();
  endfunction

  // The bins as named cover points of wh_tb_cover_pkg, which a test can require.
  function void export_points();
    string kinds[3] = '{"alu", "store", "branch"};
    string conds[6] = '{"none", "serializing", "store_load", "two_taken", "indirect",
                        "cycle"};
    longint unsigned n;
    for (int k = 0; k < NUM_KINDS; k++) begin
      n = 0;
      for (int d = 1; d < SCOPE; d++) n += pair_hits[k][d];
      wh_tb_cover_pkg::hit($sformatf("cg_pair_%s_tail", kinds[k]), n);
      n = 0;
      for (int d = 1; d < SCOPE; d++) n += irq_pair_hits[k][d];
      wh_tb_cover_pkg::hit($sformatf("cg_irq_pair_%s_tail", kinds[k]), n);
    end
    for (int c = 0; c < NUM_CONDS; c++) begin
      n = 0;
      for (int k = 0; k < NUM_KINDS; k++) n += cond_hits[k][c];
      wh_tb_cover_pkg::hit($sformatf("cg_pair_cond_%s", conds[c]), n);
    end
    wh_tb_cover_pkg::hit("cg_pair_split", split_hits);
    wh_tb_cover_pkg::hit("cg_step_same_cycle", step_same_cycle_hits);
    for (int i = 1; i <= 4; i++)
    wh_tb_cover_pkg::hit($sformatf("cg_retire_%0d", i), retire_hits[i]);
  endfunction
endclass
