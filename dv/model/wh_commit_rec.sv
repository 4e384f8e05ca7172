// wh_commit_rec: one retired instruction, as reported by one slot of the commit trace
// port or as produced by the reference model. The memory fields are filled by the
// model only (the trace port does not carry them) and serve logging and the UART
// and test-finisher handling of the standalone harness.
class wh_commit_rec;
  bit [63:0]   pc;
  bit [31:0]   insn;       // 16-bit RVC parcel in [15:0] with [31:16] zero
  bit          rd_valid;   // writes a register: an x register other than x0, or any f register
  bit          rd_fp;      // the destination is an FP register (rd_data: its 64 bits)
  bit [4:0]    rd;
  bit [63:0]   rd_data;
  bit [1:0]    priv;       // privilege mode in which the instruction executed
  // Memory access of the instruction (model only).
  bit          mem_valid;
  bit          mem_write;
  bit          mem_io;     // physical address in the I/O region
  bit [63:0]   mem_vaddr;
  bit [63:0]   mem_paddr;
  int unsigned mem_size;   // bytes
  bit [63:0]   mem_wdata;  // store data, right-aligned

  function new();
    pc = '0;
    insn = '0;
    rd_valid = 1'b0;
    rd_fp = 1'b0;
    rd = '0;
    rd_data = '0;
    priv = 2'd3;
    mem_valid = 1'b0;
    mem_write = 1'b0;
    mem_io = 1'b0;
    mem_vaddr = '0;
    mem_paddr = '0;
    mem_size = 0;
    mem_wdata = '0;
  endfunction

  // Register name: x5, f5.
  function string rd_name();
    string c;
    c = rd_fp ? "f" : "x";
    return $sformatf("%s%0d", c, rd);
  endfunction

  // Register class and name: "integer register x5", "FP register f5".
  function string rd_desc();
    string c;
    c = rd_fp ? "FP" : "integer";
    return {c, " register ", rd_name()};
  endfunction

  // Commit log line in the project's text format (Spike --log-commits style; an FP
  // destination is written f and its 64 bits).
  function string to_log_line();
    string s;
    string c;
    s = $sformatf("core   0: %0d 0x%016h (0x%08h)", priv, pc, insn);
    c = rd_fp ? "f" : "x";
    if (rd_valid) begin
      if (rd < 5'd10) s = {s, $sformatf(" %s %0d 0x%016h", c, rd, rd_data)};
      else s = {s, $sformatf(" %s%0d 0x%016h", c, rd, rd_data)};
    end
    return s;
  endfunction

  // Log line followed by the memory access, for messages.
  function string to_string();
    string s;
    s = to_log_line();
    if (mem_valid) begin
      s = {
        s,
        $sformatf(
            " %s %0d bytes va 0x%016h pa 0x%016h%s",
            mem_write ? "store" : "load",
            mem_size,
            mem_vaddr,
            mem_paddr,
            mem_io ? " (I/O)" : ""
        )
      };
      if (mem_write) s = {s, $sformatf(" data 0x%016h", mem_wdata)};
    end
    return s;
  endfunction
endclass
