// wh_tb_axi_fetch_error: a transient error on the instruction reads of one 64-byte line (a
// memory whose read failed once, not a failed range as wh_tb_err_region). The AXI slave
// agent answers the n-th instruction read (ARPROT bit 2 set: I-cache refills, next-line
// prefetches and uncached fetches) that covers the line with an error on every beat and
// serves every other read of the line normally; data reads are not counted. Plusargs:
// +axi_fetch_err_addr=<hex> (an address in the line) or +axi_fetch_err_sym=<symbol> (its
// address in the program's ELF, set by locate()); +axi_fetch_err_read=<n> [1];
// +axi_fetch_err_resp=<slverr|decerr> [slverr]. Without +axi_fetch_err_addr or
// +axi_fetch_err_sym the agent has no hook.
// The reference model gets one access fault at the line when the failing read's address
// is accepted: its next access of the line faults. That is the fetch the core made the
// read for only if the program makes no other access of the line between them and no
// prefetch or wrong-path fetch makes the failing read (the model lags the core, so it is
// never earlier).
// Check at the end of the test (check(), fails it): the failing read happened, and at
// least +axi_fetch_err_reads_after=<n> [0] instruction reads of the line followed it.
typedef class wh_tb_env;
typedef class wh_tb_elf;

class wh_tb_axi_fetch_error;
  wh_tb_env        env;
  string           sym;
  bit              located;
  bit [63:0]       line;
  int unsigned     fail_read;
  bit [1:0]        resp;
  int unsigned     reads_after_min;
  int unsigned     n_reads;      // instruction reads of the line so far
  bit              failed_read;  // the failing read's address has been accepted
  string           errors[$];

  function new(wh_tb_env env_arg);
    env = env_arg;
    sym = "";
    located = 1'b0;
    line = '0;
    fail_read = 1;
    resp = wh_tb_err_region::RESP_SLVERR;
    reads_after_min = 0;
    n_reads = 0;
    failed_read = 1'b0;
  endfunction

  // The hook the plusargs ask for, or null; a malformed plusarg is in errors.
  static function wh_tb_axi_fetch_error from_plusargs(wh_tb_env env_arg);
    bit [63:0] a;
    string s;
    wh_tb_axi_fetch_error r;
    r = new(env_arg);
    if ($value$plusargs("axi_fetch_err_addr=%h", a)) begin
      r.line = a & ~64'h3F;
      r.located = 1'b1;
    end else if (!$value$plusargs("axi_fetch_err_sym=%s", r.sym)) begin
      return null;
    end
    if ($value$plusargs("axi_fetch_err_read=%d", r.fail_read) && r.fail_read == 0) begin
      r.errors.push_back("+axi_fetch_err_read must be 1 or more");
    end
    void'($value$plusargs("axi_fetch_err_reads_after=%d", r.reads_after_min));
    if ($value$plusargs("axi_fetch_err_resp=%s", s)) begin
      if (s == "decerr") r.resp = wh_tb_err_region::RESP_DECERR;
      else if (s != "slverr") r.errors.push_back({"+axi_fetch_err_resp=", s, ": slverr|decerr"});
    end
    return r;
  endfunction

  // Before the run: the line of +axi_fetch_err_sym in the program's ELF. Returns an error
  // message, empty on success.
  function string locate(string elf_path);
    wh_tb_elf  elf;
    string     err;
    bit        found;
    bit [63:0] a;
    if (errors.size() > 0) return errors[0];
    if (located) return "";
    elf = new();
    err = elf.load(elf_path);
    if (err != "") return {"+axi_fetch_err_sym: ", err};
    a = elf.symbol(sym, found);
    if (!found) return {"+axi_fetch_err_sym: no symbol ", sym, " in ", elf_path};
    line = a & ~64'h3F;
    located = 1'b1;
    return "";
  endfunction

  // A read whose address the slave has just accepted, its response code already set: the
  // failing read gets the error and arms the model's access fault.
  function void accept(wh_tb_axi_txn t, longint unsigned core_cycle);
    bit [63:0] first;
    if (!located || t.is_write || !t.prot[2]) return;
    first = 64'(t.start_addr());
    if (!(line < first + t.bytes() && first < line + 64'd64)) return;
    n_reads++;
    if (n_reads != fail_read) return;
    t.resp = resp;
    failed_read = 1'b1;
    $display(
        "tb: AXI fetch error: instruction read %0d of line 0x%010h (id %0d) answered %s %s %0d",
        n_reads, line, t.id, resp == wh_tb_err_region::RESP_SLVERR ? "SLVERR" : "DECERR",
        "at core cycle", core_cycle);
    env.model.add_access_fault_once(line, 64'd64);
  endfunction

  // Empty when the failing read happened and enough reads of the line followed it.
  function string check();
    if (errors.size() > 0) return errors[0];
    if (!located) return {"+axi_fetch_err_sym=", sym, ": never located"};
    if (!failed_read) begin
      return $sformatf(
          "AXI fetch error: instruction read %0d of line 0x%010h never came (%0d reads)",
          fail_read,
          line,
          n_reads
      );
    end
    if (n_reads - fail_read < reads_after_min) begin
      return $sformatf(
          "AXI fetch error: %0d instruction reads of line 0x%010h after the failing one, %s %0d",
          n_reads - fail_read,
          line,
          "expected at least",
          reads_after_min
      );
    end
    return "";
  endfunction

  function void report();
    $display("tb: AXI fetch error: line 0x%010h, %0d instruction reads, read %0d failed: %0d",
             line, n_reads, fail_read, failed_read);
  endfunction
endclass
