// wh_tb_axi_rewrite: another bus master's write of one doubleword (a PTE), applied by the
// AXI slave agent to its memory right after it has served the core's n-th read that
// covers the doubleword (+axi_rewrite_read, default 1), so that it lands between the
// core's read of the PTE (a page walk) and anything the core does with it afterwards.
// Configured by plusargs: +axi_rewrite_addr=<hex> (8-byte aligned physical address),
// +axi_rewrite_value=<hex>; without +axi_rewrite_addr the agent has no hook. The write goes
// through the environment's external_write: into the agent's memory (clearing the exclusive
// monitors it overlaps) and into the reference model's memory in the same cycle.
// Check (fails the test): once rewritten, every later write of the core that covers the
// doubleword must leave it equal to the rewritten value, except for A and D being set
// when the rewritten value is a valid PTE (the hardware update may set them on the new
// value); any other value means the core wrote back a stale copy over the other master's
// PTE, or set A or D on a PTE that is not valid.
typedef class wh_tb_env;

class wh_tb_axi_rewrite;
  localparam bit [63:0] PTE_V = 64'h1;
  localparam bit [63:0] PTE_AD = 64'hC0;

  wh_tb_env        env;
  wh_tb_mem        mem;
  wh_tb_status     status;
  bit [63:0]       addr;
  bit [63:0]       value;
  int unsigned     after_reads;
  int unsigned     n_reads;
  bit              rewritten;
  longint unsigned n_checked_writes;

  function new(wh_tb_env env_arg, wh_tb_mem mem_arg, wh_tb_status status_arg, bit [63:0] addr_arg,
               bit [63:0] value_arg, int unsigned after_reads_arg);
    env = env_arg;
    mem = mem_arg;
    status = status_arg;
    addr = addr_arg & ~64'h7;
    value = value_arg;
    after_reads = (after_reads_arg == 0) ? 1 : after_reads_arg;
    n_reads = 0;
    rewritten = 1'b0;
    n_checked_writes = 0;
  endfunction

  // The hook the plusargs ask for, or null.
  static function wh_tb_axi_rewrite from_plusargs(wh_tb_env env_arg, wh_tb_mem mem_arg,
                                                  wh_tb_status status_arg);
    bit [63:0] a;
    bit [63:0] v;
    int unsigned n;
    wh_tb_axi_rewrite r;
    if (!$value$plusargs("axi_rewrite_addr=%h", a)) return null;
    if (!$value$plusargs("axi_rewrite_value=%h", v)) v = 64'd0;
    if (!$value$plusargs("axi_rewrite_read=%d", n)) n = 1;
    r = new(env_arg, mem_arg, status_arg, a, v, n);
    return r;
  endfunction

  protected function bit covers(wh_tb_axi_txn t);
    bit [63:0] first;
    first = 64'(t.addr) & ~(t.bytes() - 64'd1);
    return addr >= first && addr < first + t.bytes();
  endfunction

  // A read transaction whose last beat the slave has just sent.
  function void read_done(wh_tb_axi_txn t);
    if (rewritten || !covers(t)) return;
    n_reads++;
    if (n_reads < after_reads) return;
    $display("tb: AXI rewrite: %h := %h after read %0d of its line (was %h)", addr, value, n_reads,
             mem.read(addr, 8));
    env.external_write(addr, value, 8);
    rewritten = 1'b1;
  endfunction

  // A write transaction the slave has just performed.
  function void write_done(wh_tb_axi_txn t);
    bit [63:0] now;
    bit [63:0] allowed;
    if (!rewritten || !covers(t)) return;
    n_checked_writes++;
    now = mem.read(addr, 8);
    allowed = value[0] ? PTE_AD : 64'd0;
    if ((now & ~allowed) != (value & ~allowed)) begin
      status.fail($sformatf(
                  "AXI rewrite: the core wrote %h over the PTE at %h that another master set to %h",
                  now,
                  addr,
                  value
                  ));
    end
  endfunction
endclass
