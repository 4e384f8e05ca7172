// wh_tb_axi_txn: one AXI4 transaction inside the slave agent: the address channel's
// fields, the core cycle of its handshake, when its response may start, its response
// code, and for reads the next beat to send; for writes the data beats received.
class wh_tb_axi_txn;
  bit              is_write;
  bit [3:0]        id;
  bit [39:0]       addr;
  bit [7:0]        len;
  bit [2:0]        size;
  bit [1:0]        burst;
  bit [3:0]        cache;
  bit [2:0]        prot;
  bit              lock;         // AxLOCK: an exclusive access
  bit              excl_plain;   // an ordinary write after an exclusive read answered OKAY
  longint unsigned addr_cycle;   // core cycle of the address handshake
  longint unsigned ready_cycle;  // core cycle from which the response may be offered
  bit [1:0]        resp;
  int unsigned     beat;         // read: next beat to send; write: beats received
  bit [127:0]      wdata[$];
  bit [15:0]       wstrb[$];
  longint unsigned seq;          // order of the address handshakes
  bit              spurious;     // an injected response with no transaction behind it
  bit [2:0]        violation;    // injected violation (mwhbuserr cause 2 to 6), or 0
  bit              silent;       // nothing follows the violation: no beat after a missing
                                 // RLAST, no B after an early response (wh_tb_axi_violation)
  bit              early;        // a write answered early (violation kind 6, either form)

  function new(bit is_write_arg);
    is_write = is_write_arg;
    beat = 0;
    resp = 2'b00;
    spurious = 1'b0;
    violation = 3'd0;
    silent = 1'b0;
    early = 1'b0;
  endfunction

  // Beats the slave sends: one more than the burst when RLAST is withheld (none more when
  // silent), two when it comes early (on the second beat)
  function int unsigned beats_sent();
    if (violation == 3'd3) return 2;
    if (violation == 3'd4) return silent ? int'(len) + 1 : int'(len) + 2;
    return int'(len) + 1;
  endfunction

  // RLAST of beat k: on the last beat sent, never on a silent read with RLAST missing
  function bit rlast_of(int unsigned k);
    return k == beats_sent() - 1 && !(violation == 3'd4 && silent);
  endfunction

  function bit [63:0] bytes();
    return 64'(len + 1) << size;
  endfunction

  // Lowest address of the bytes the burst covers (a WRAP burst: its aligned block)
  function bit [39:0] start_addr();
    if (burst == 2'b10) return addr & ~(40'(bytes()) - 40'd1);
    return addr;
  endfunction

  // Address of beat k of an INCR or WRAP burst (AXI4 specification, "Burst address"): a
  // WRAP burst counts up from its aligned start address and wraps at the boundary of
  // (len + 1) << size bytes.
  function bit [39:0] beat_addr(int unsigned k);
    bit [39:0] a;
    bit [39:0] wrap_bytes;
    bit [39:0] lower;
    a = addr & ~((40'd1 << size) - 40'd1);
    if (burst == 2'b10) begin
      wrap_bytes = 40'(len + 1) << size;
      lower = addr & ~(wrap_bytes - 40'd1);
      return lower + ((a - lower + (40'(k) << size)) & (wrap_bytes - 40'd1));
    end
    return k == 0 ? addr : a + (40'(k) << size);
  endfunction

  function string to_string();
    return $sformatf(
        "%s%s id %0d addr 0x%010h len %0d size %0d burst %0d cache %b prot %b",
        lock ? "exclusive " : "",
        is_write ? "write" : "read",
        id,
        addr,
        len,
        size,
        burst,
        cache,
        prot
    );
  endfunction
endclass
