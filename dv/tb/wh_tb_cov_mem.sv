// wh_tb_cov_mem: covergroups over the memory accesses and privilege of the retired
// stream, sampled with the reference model's record of each retired instruction (its
// physical address and size; the trace does not carry them):
// - cg_alias: a load whose bytes overlap one of the last 64 retired stores: retired
//   distance (1, 2..4, 5..16, 17..64) by overlap (the same bytes, within the store,
//   partly outside it), and whether the two used different virtual addresses;
// - cg_atomic: LR, SC that succeeded, SC that failed, AMO, by width;
// - cg_priv: retired instructions by privilege and translation (satp mode), uncached
//   accesses by privilege.
// get_coverage() is not usable in Verilator, so the class keeps its own counts.
class wh_tb_cov_mem;
  localparam int HISTORY = 64;
  localparam int NUM_DIST = 4;
  localparam int NUM_OVL = 3;  // 0 exact, 1 contained, 2 partial

  bit [1:0] dist_bin;
  bit [1:0] ovl;
  bit       other_va;
  bit [1:0] amo_kind;  // 0 LR, 1 SC ok, 2 SC failed, 3 AMO
  bit       amo_d;
  bit [1:0] priv;
  bit       vm_on;
  bit       io;

  longint unsigned alias_hits[NUM_DIST][NUM_OVL];
  longint unsigned alias_other_va;
  longint unsigned amo_hits[4][2];
  longint unsigned priv_hits[4][2];
  longint unsigned io_hits[4];

  protected bit [63:0] st_pa[$];
  protected bit [63:0] st_va[$];
  protected int unsigned st_size[$];
  protected longint unsigned st_idx[$];
  protected longint unsigned n;

  covergroup cg_alias;
    cp_dist: coverpoint dist_bin {
      bins d1 = {0}; bins d2_4 = {1}; bins d5_16 = {2}; bins d17_64 = {3};
    }
    cp_ovl: coverpoint ovl {bins exact = {0}; bins contained = {1}; bins partial = {2};}
    cp_va: coverpoint other_va;
    x_dist_ovl: cross cp_dist, cp_ovl;
  endgroup

  covergroup cg_atomic;
    cp_kind: coverpoint amo_kind {
      bins lr = {0}; bins sc_ok = {1}; bins sc_fail = {2}; bins amo = {3};
    }
    cp_width: coverpoint amo_d;
    x_kind_width: cross cp_kind, cp_width;
  endgroup

  covergroup cg_priv;
    cp_priv: coverpoint priv {bins u = {0}; bins s = {1}; bins m = {3};}
    cp_vm: coverpoint vm_on;
    cp_io: coverpoint io;
    x_priv_vm: cross cp_priv, cp_vm;
  endgroup

  function new();
    cg_alias = new();
    cg_atomic = new();
    cg_priv = new();
    foreach (alias_hits[d, o]) alias_hits[d][o] = 0;
    foreach (amo_hits[k, w]) amo_hits[k][w] = 0;
    foreach (priv_hits[p, v]) priv_hits[p][v] = 0;
    foreach (io_hits[p]) io_hits[p] = 0;
    alias_other_va = 0;
    n = 0;
  endfunction

  protected static function bit [1:0] dist_of(longint unsigned d);
    if (d <= 1) return 2'd0;
    if (d <= 4) return 2'd1;
    if (d <= 16) return 2'd2;
    return 2'd3;
  endfunction

  // m: the model's record of the retired instruction; satp_mode: the model's satp.MODE.
  function void sample (wh_commit_rec m, bit [3:0] satp_mode);
    bit [63:0] lo;
    bit [63:0] hi;
    n++;
    priv = m.priv;
    vm_on = satp_mode != 4'd0 && m.priv != 2'd3;
    io = m.mem_valid && m.mem_io;
    priv_hits[priv][vm_on]++;
    if (io) io_hits[priv]++;
    cg_priv.sample();
    if (m.insn[6:0] == 7'h2F) sample_atomic(m);
    if (!m.mem_valid || m.mem_io) return;
    if (m.mem_write) begin
      st_pa.push_back(m.mem_paddr);
      st_va.push_back(m.mem_vaddr);
      st_size.push_back(m.mem_size);
      st_idx.push_back(n);
      if (st_pa.size() > HISTORY) begin
        void'(st_pa.pop_front());
        void'(st_va.pop_front());
        void'(st_size.pop_front());
        void'(st_idx.pop_front());
      end
      return;
    end
    lo = m.mem_paddr;
    hi = m.mem_paddr + 64'(m.mem_size);
    for (int i = st_pa.size() - 1; i >= 0; i--) begin
      if (n - st_idx[i] > HISTORY) break;
      if (lo >= st_pa[i] + 64'(st_size[i]) || hi <= st_pa[i]) continue;
      dist_bin = dist_of(n - st_idx[i]);
      if (lo == st_pa[i] && m.mem_size == st_size[i]) ovl = 2'd0;
      else if (lo >= st_pa[i] && hi <= st_pa[i] + 64'(st_size[i])) ovl = 2'd1;
      else ovl = 2'd2;
      other_va = (m.mem_vaddr - st_va[i]) != (m.mem_paddr - st_pa[i]);
      alias_hits[dist_bin][ovl]++;
      if (other_va) alias_other_va++;
      cg_alias.sample();
      return;
    end
  endfunction

  protected function void sample_atomic(wh_commit_rec m);
    case (m.insn[31:27])
      5'b00010: amo_kind = 2'd0;
      5'b00011: amo_kind = m.rd_data == 64'd0 ? 2'd1 : 2'd2;
      default: amo_kind = 2'd3;
    endcase
    amo_d = m.insn[12];
    amo_hits[amo_kind][amo_d]++;
    cg_atomic.sample();
  endfunction

  function void report();
    string s;
    string dn[NUM_DIST] = '{"1", "2-4", "5-16", "17-64"};
    string on[NUM_OVL] = '{"exact", "contained", "partial"};
    string an[4] = '{"lr", "sc ok", "sc failed", "amo"};
    string pn;
    s = "";
    foreach (alias_hits[d, o]) s = {s, $sformatf(" %s/%s:%0d", dn[d], on[o], alias_hits[d][o])};
    $display("tb: coverage: store-to-load by distance/overlap:%s; other virtual address %0d", s,
             alias_other_va);
    s = "";
    foreach (amo_hits[k, w]) s = {s, $sformatf(" %s.%s:%0d", an[k], w ? "d" : "w", amo_hits[k][w])};
    $display("tb: coverage: atomics:%s", s);
    s = "";
    foreach (priv_hits[p, v]) begin
      if (p == 2) continue;
      pn = p == 0 ? "U" : p == 1 ? "S" : "M";
      if (v) pn = {pn, "/Sv39"};
      s = {s, $sformatf(" %s:%0d", pn, priv_hits[p][v])};
    end
    $display("tb: coverage: retired by privilege:%s; uncached U %0d S %0d M %0d", s, io_hits[0],
             io_hits[1], io_hits[3]);
  endfunction
endclass
