// wh_tb_axi_read_error: a transient read error of one 64-byte line (a memory whose read
// failed once, not a failed range as wh_tb_err_region). The AXI slave agent answers the
// n-th data read (ARPROT bit 2 clear) that covers the line with an error on every beat and
// serves every other access of the line normally. Plusargs: +axi_read_err_addr=<hex> (an
// address in the line) or +axi_read_err_sym=<symbol> (its address in the program's ELF,
// set by locate()); +axi_read_err_read=<n> [1]; +axi_read_err_resp=<slverr|decerr>
// [slverr]; +axi_read_err_rlast=<early|late|none> breaks the failing line read's RLAST as
// well (wh_tb_axi_violation): early on the second beat (mwhbuserr cause 3), late on a
// fifth beat after a fourth without it (cause 4), none (four beats without RLAST and
// nothing after: cause 4, the ID returns at the core's violation timeout). Without
// +axi_read_err_addr or +axi_read_err_sym the agent has no hook. Instruction reads are
// not counted (an I-cache next-line prefetch cannot take the failing read).
// The reference model gets one access fault at the line when the failing read's address
// is accepted: its next access of the line faults. That is the access the core made the
// read for only if the program makes no other access of the line between them (the
// model lags the core, so it is never earlier).
// Check at the end of the test (check(), fails it): the failing read happened, and at
// least +axi_read_err_reads_after=<n> [0] data reads of the line followed it.
typedef class wh_tb_env;
typedef class wh_tb_elf;

class wh_tb_axi_read_error;
  wh_tb_env        env;
  string           sym;
  bit              located;
  bit [63:0]       line;
  int unsigned     fail_read;
  bit [1:0]        resp;
  bit [2:0]        rlast_break;  // violation cause of the failing line read, or 0
  bit              rlast_none;   // with cause 4: nothing after the fourth beat
  int unsigned     reads_after_min;
  int unsigned     n_reads;      // data reads of the line so far
  bit              failed_read;  // the failing read has come (its address accepted)
  longint unsigned fail_cycle;   // core cycle of its address handshake
  string           errors[$];

  function new(wh_tb_env env_arg);
    env = env_arg;
    sym = "";
    located = 1'b0;
    line = '0;
    fail_read = 1;
    resp = wh_tb_err_region::RESP_SLVERR;
    rlast_break = 3'd0;
    rlast_none = 1'b0;
    reads_after_min = 0;
    n_reads = 0;
    failed_read = 1'b0;
    fail_cycle = 0;
  endfunction

  // The hook the plusargs ask for, or null; a malformed plusarg is in errors.
  static function wh_tb_axi_read_error from_plusargs(wh_tb_env env_arg);
    bit [63:0] a;
    string s;
    wh_tb_axi_read_error r;
    r = new(env_arg);
    if ($value$plusargs("axi_read_err_addr=%h", a)) begin
      r.line = a & ~64'h3F;
      r.located = 1'b1;
    end else if (!$value$plusargs("axi_read_err_sym=%s", r.sym)) begin
      return null;
    end
    if ($value$plusargs("axi_read_err_read=%d", r.fail_read) && r.fail_read == 0) begin
      r.errors.push_back("+axi_read_err_read must be 1 or more");
    end
    void'($value$plusargs("axi_read_err_reads_after=%d", r.reads_after_min));
    if ($value$plusargs("axi_read_err_resp=%s", s)) begin
      if (s == "decerr") r.resp = wh_tb_err_region::RESP_DECERR;
      else if (s != "slverr") r.errors.push_back({"+axi_read_err_resp=", s, ": slverr|decerr"});
    end
    if ($value$plusargs("axi_read_err_rlast=%s", s)) begin
      case (s)
        "early": r.rlast_break = wh_tb_axi_violation::C_RLAST_EARLY;
        "late": r.rlast_break = wh_tb_axi_violation::C_RLAST_MISSING;
        "none": begin
          r.rlast_break = wh_tb_axi_violation::C_RLAST_MISSING;
          r.rlast_none = 1'b1;
        end
        default: r.errors.push_back({"+axi_read_err_rlast=", s, ": early|late|none"});
      endcase
    end
    return r;
  endfunction

  // Before the run: the line of +axi_read_err_sym in the program's ELF. Returns an error
  // message, empty on success.
  function string locate(string elf_path);
    wh_tb_elf elf;
    string    err;
    bit       found;
    bit [63:0] a;
    if (errors.size() > 0) return errors[0];
    if (located) return "";
    elf = new();
    err = elf.load(elf_path);
    if (err != "") return {"+axi_read_err_sym: ", err};
    a = elf.symbol(sym, found);
    if (!found) return {"+axi_read_err_sym: no symbol ", sym, " in ", elf_path};
    line = a & ~64'h3F;
    located = 1'b1;
    return "";
  endfunction

  // The failing read's answer, for the log.
  protected function string kind();
    string k;
    k = resp == wh_tb_err_region::RESP_SLVERR ? "SLVERR" : "DECERR";
    if (rlast_break == wh_tb_axi_violation::C_RLAST_EARLY) return {k, ", RLAST early"};
    if (rlast_break != 3'd0) return {k, rlast_none ? ", no RLAST" : ", RLAST late"};
    return k;
  endfunction

  // A read whose address the slave has just accepted, its response code already set: the
  // failing read gets this error (and its RLAST break) and arms the model's access fault.
  function void accept(wh_tb_axi_txn t, longint unsigned core_cycle);
    bit [63:0] first;
    if (!located || t.is_write || t.prot[2]) return;
    first = 64'(t.start_addr());
    if (!(line < first + t.bytes() && first < line + 64'd64)) return;
    n_reads++;
    if (n_reads != fail_read) return;
    t.resp = resp;
    if (t.len == 8'd3) begin
      t.violation = rlast_break;
      t.silent = rlast_none;
    end
    failed_read = 1'b1;
    fail_cycle = core_cycle;
    $display("tb: AXI read error: read %0d of line 0x%010h answered %s at core cycle %0d", n_reads,
             line, kind(), core_cycle);
    env.model.add_access_fault_once(line, 64'd64);
  endfunction

  // Empty when the failing read happened and enough reads of the line followed it.
  function string check();
    if (errors.size() > 0) return errors[0];
    if (!located) return {"+axi_read_err_sym=", sym, ": never located"};
    if (!failed_read) begin
      return $sformatf(
          "AXI read error: read %0d of line 0x%010h never came (%0d reads)",
          fail_read,
          line,
          n_reads
      );
    end
    if (n_reads - fail_read < reads_after_min) begin
      return $sformatf(
          "AXI read error: %0d reads of line 0x%010h after the failing one, %s %0d",
          n_reads - fail_read,
          line,
          "expected at least",
          reads_after_min
      );
    end
    return "";
  endfunction

  function void report();
    if (!failed_read) begin
      $display("tb: AXI read error: line 0x%010h, %0d data reads, read %0d never came", line,
               n_reads, fail_read);
      return;
    end
    $display("tb: AXI read error: line 0x%010h, %0d data reads, read %0d failed (core cycle %0d)",
             line, n_reads, fail_read, fail_cycle);
  endfunction
endclass
