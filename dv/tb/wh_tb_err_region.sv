// wh_tb_err_region: a physical address range for which the AXI slave agent answers
// every transaction that touches it with an error response (SLVERR or DECERR). The
// same range is declared to the reference model as an access-fault region. A region of
// writes only answers its error to write transactions alone: its reads are served
// without error, so loads and stores there complete (no access fault in the model), and
// the write-back of a dirty line of it fails (the failed write changes nothing), which
// the core can report only in mwhbuserr.
class wh_tb_err_region;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  bit [63:0] base;
  bit [63:0] size;
  bit [1:0]  resp;
  // Line reads of the region also break RLAST, early (3) or missing (4), an AXI protocol
  // violation (wh_tb_axi_violation); 0: errors only
  bit [2:0]  rlast_break;
  bit        writes_only;  // only write transactions get the error

  function new(bit [63:0] base_arg, bit [63:0] size_arg, bit [1:0] resp_arg);
    base = base_arg;
    size = size_arg;
    resp = resp_arg;
    rlast_break = 3'd0;
    writes_only = 1'b0;
  endfunction

  // True if an access of the program to the region is an access fault (the reference
  // model's fault region): every region but one of writes only.
  function bit faults_access();
    return !writes_only;
  endfunction

  // True if a transaction (a write when is_write) of [addr, addr + bytes) gets the error.
  function bit answers_error(bit [63:0] addr, bit [63:0] bytes, bit is_write);
    return overlaps(addr, bytes) && (is_write || !writes_only);
  endfunction

  // True if [addr, addr + bytes) overlaps the region.
  function bit overlaps(bit [63:0] addr, bit [63:0] bytes);
    return addr < base + size && base < addr + bytes;
  endfunction

  function string to_string();
    return $sformatf(
        "0x%010h..0x%010h %s%s",
        base,
        base + size - 64'd1,
        resp == RESP_SLVERR ? "SLVERR" : "DECERR",
        writes_only ? " (writes only)" : ""
    );
  endfunction
endclass
