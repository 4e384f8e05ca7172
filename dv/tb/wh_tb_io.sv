// wh_tb_io: the bench's devices in the I/O region of the memory map (the integration
// chapter's memory map; QEMU virt addresses where QEMU has the device):
//   0x0000_0700..0x0000_07FF  debug agent: resume flag at 0x7F0 (reads 1 to resume),
//                             command at 0x7F4 (a 32-bit word, bit 0 a command, bit 1
//                             a dcsr command; the ROM clears it), the command's
//                             tselect 0x7E0, tdata2 0x7E8, tdata1 0x7F8, the dcsr
//                             command's bits to clear 0x7C0 and to set 0x7C8; the ROM
//                             reports dcsr at 0x7D0 and dpc at 0x7D8. For programs
//                             (bench only): a 32-bit write of n to 0x7B0 asks for n
//                             halt requests, of n to 0x7B8 for a halt request followed
//                             by n single steps; 0x7B0 reads the number of those
//                             halt requests resumed (a step sequence's at its last
//                             resume), 0x7B8 the number of step entries
//   0x0000_0800..0x0000_08FF  debug module ROM (DM_HALT_ADDR 0x800, exception 0x808),
//                             memory-backed, written by the debug agent
//   0x0010_0000..0x0010_0FFF  test finisher: 32-bit write 0x5555 pass,
//                             (code << 16) | 0x3333 fail
//   0x0200_0000..0x0200_FFFF  CLINT: msip +0x0 (irq_m_soft), mtimecmp +0x4000
//                             (irq_m_timer while mtime >= mtimecmp), mtime +0xBFF8
//   0x0300_0000..0x0300_0FFF  interrupt acknowledge (bench only): a write clears the
//                             interrupt agent's levels given as mip bits (3, 7, 9, 11);
//                             a read returns them
//   0x1000_0000..0x1000_00FF  UART (16550 transmit register at +0, LSR at +5 reads 0x60)
//   0x2000_0000..0x2000_0FFF  scratch registers (bench only): memory-backed, for I/O
//                             loads and stores of random streams
// Every other I/O address answers DECERR; those ranges are declared to the reference
// model as access-fault regions. Devices are accessed in aligned doublewords with byte
// strobes; reads have no side effect, since the core's instruction fetch may read the
// I/O region speculatively.
class wh_tb_io;
  localparam bit [63:0] IO_LIMIT = 64'h8000_0000;
  localparam bit [63:0] DBG_BASE = 64'h0000_0700;
  localparam bit [63:0] DBG_FLAG = 64'h0000_07F0;  // resume flag, command word above
  localparam bit [63:0] DBG_TSELECT = 64'h0000_07E0;
  localparam bit [63:0] DBG_TDATA2 = 64'h0000_07E8;
  localparam bit [63:0] DBG_TDATA1 = 64'h0000_07F8;
  localparam bit [63:0] DBG_DCSR = 64'h0000_07D0;
  localparam bit [63:0] DBG_DPC = 64'h0000_07D8;
  localparam bit [63:0] DBG_DCSR_CLEAR = 64'h0000_07C0;
  localparam bit [63:0] DBG_DCSR_SET = 64'h0000_07C8;
  localparam bit [63:0] DBG_HALTS = 64'h0000_07B0;
  localparam bit [63:0] DBG_STEPS = 64'h0000_07B8;
  localparam bit [63:0] ROM_BASE = 64'h0000_0800;
  localparam bit [63:0] ROM_SIZE = 64'h100;
  localparam bit [63:0] FINISHER = 64'h0010_0000;
  localparam bit [63:0] CLINT = 64'h0200_0000;
  localparam bit [63:0] CLINT_MTIMECMP = 64'h4000;
  localparam bit [63:0] CLINT_MTIME = 64'hBFF8;
  localparam bit [63:0] IRQ_ACK = 64'h0300_0000;
  localparam bit [63:0] UART = 64'h1000_0000;
  localparam bit [63:0] SCRATCH = 64'h2000_0000;
  localparam bit [63:0] SCRATCH_SIZE = 64'h1000;

  wh_tb_mem        mem;
  // Device state
  bit              finisher_written;
  bit [31:0]       finisher_value;
  string           uart_line;
  int unsigned     uart_chars;
  bit              msip;
  bit [63:0]       mtimecmp;
  bit [63:0]       mtime;          // updated by the mtime agent every system clock cycle
  bit [63:0]       irq_levels;     // interrupt agent's levels as mip bits
  bit              debug_resume;
  // Debug agent command: the ROM writes tselect, tdata2, tdata1 from these and reports
  // dcsr and dpc
  bit              debug_cmd;
  bit [63:0]       debug_tselect;
  bit [63:0]       debug_tdata2;
  bit [63:0]       debug_tdata1;
  bit [63:0]       debug_dcsr;
  bit [63:0]       debug_dpc;
  bit              debug_reported;
  // dcsr command (debug_cmd_dcsr): the ROM clears, then sets these dcsr bits instead of
  // writing the trigger
  bit              debug_cmd_dcsr;
  bit [63:0]       debug_dcsr_clear;
  bit [63:0]       debug_dcsr_set;
  // The program's requests to the debug agent (taken and cleared by it), and their counts
  int unsigned     debug_halts_asked;
  int unsigned     debug_steps_asked;
  int unsigned     debug_halts_done;
  int unsigned     debug_steps_done;
  int unsigned     n_reads;
  int unsigned     n_writes;

  function new(wh_tb_mem mem_arg);
    mem = mem_arg;
    reset();
  endfunction

  // Power-on state of the devices (the program image and ROM are kept in mem).
  function void reset();
    finisher_written = 1'b0;
    finisher_value = '0;
    uart_line = "";
    uart_chars = 0;
    msip = 1'b0;
    mtimecmp = '1;
    irq_levels = '0;
    debug_resume = 1'b0;
    debug_cmd = 1'b0;
    debug_tselect = '0;
    debug_tdata2 = '0;
    debug_tdata1 = '0;
    debug_dcsr = '0;
    debug_dpc = '0;
    debug_reported = 1'b0;
    debug_cmd_dcsr = 1'b0;
    debug_dcsr_clear = '0;
    debug_dcsr_set = '0;
    debug_halts_asked = 0;
    debug_steps_asked = 0;
    debug_halts_done = 0;
    debug_steps_done = 0;
    n_reads = 0;
    n_writes = 0;
  endfunction

  static function bit is_io(bit [63:0] addr);
    return addr < IO_LIMIT;
  endfunction

  protected static function bit in(bit [63:0] a, bit [63:0] base, bit [63:0] size);
    return a >= base && a < base + size;
  endfunction

  // Device ranges in increasing address order.
  static function void device_ranges(ref bit [63:0] base[$], ref bit [63:0] size[$]);
    base = '{DBG_BASE, ROM_BASE, FINISHER, CLINT, IRQ_ACK, UART, SCRATCH};
    size = '{64'h100, ROM_SIZE, 64'h1000, 64'h1_0000, 64'h1000, 64'h100, SCRATCH_SIZE};
  endfunction

  // True if an access of bytes at addr lies inside one device.
  static function bit mapped(bit [63:0] addr, bit [63:0] bytes);
    bit [63:0] b[$];
    bit [63:0] s[$];
    device_ranges(b, s);
    foreach (b[i]) begin
      if (addr >= b[i] && addr + bytes <= b[i] + s[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The I/O ranges that answer DECERR (complement of the devices below IO_LIMIT).
  static function void unmapped_ranges(ref bit [63:0] base[$], ref bit [63:0] size[$]);
    bit [63:0] b[$];
    bit [63:0] s[$];
    bit [63:0] next;
    device_ranges(b, s);
    base.delete();
    size.delete();
    next = 0;
    foreach (b[i]) begin
      if (b[i] > next) begin
        base.push_back(next);
        size.push_back(b[i] - next);
      end
      next = b[i] + s[i];
    end
    base.push_back(next);
    size.push_back(IO_LIMIT - next);
  endfunction

  function bit timer_level();
    return mtime >= mtimecmp;
  endfunction

  // Aligned doubleword read of a device (addr[2:0] = 0).
  function bit [63:0] read_dw(bit [63:0] a);
    n_reads++;
    if (in(a, ROM_BASE, ROM_SIZE) || in(a, SCRATCH, SCRATCH_SIZE)) return mem.read(a, 8);
    if (a == DBG_FLAG) return {30'd0, debug_cmd_dcsr, debug_cmd, 31'd0, debug_resume};
    if (a == DBG_DCSR_CLEAR) return debug_dcsr_clear;
    if (a == DBG_DCSR_SET) return debug_dcsr_set;
    if (a == DBG_HALTS) return 64'(debug_halts_done);
    if (a == DBG_STEPS) return 64'(debug_steps_done);
    if (a == DBG_TSELECT) return debug_tselect;
    if (a == DBG_TDATA2) return debug_tdata2;
    if (a == DBG_TDATA1) return debug_tdata1;
    if (a == CLINT) return {63'd0, msip};
    if (a == CLINT + CLINT_MTIMECMP) return mtimecmp;
    if (a == CLINT + CLINT_MTIME) return mtime;
    if (a == IRQ_ACK) return irq_levels;
    if (a == UART) return 64'h0000_6000_0000_0000;  // LSR (+5): transmitter empty
    return '0;
  endfunction

  // Aligned doubleword write with byte strobes.
  function void write_dw(bit [63:0] a, bit [63:0] d, bit [7:0] strb);
    bit [63:0] mask;
    n_writes++;
    mask = '0;
    for (int b = 0; b < 8; b++) if (strb[b]) mask[8*b+:8] = 8'hFF;
    if (in(a, SCRATCH, SCRATCH_SIZE)) begin
      mem.write(a, (mem.read(a, 8) & ~mask) | (d & mask), 8);
    end else if (a == DBG_FLAG && strb[7:4] == 4'hF) begin
      debug_cmd = d[32];
      debug_cmd_dcsr = d[33];
    end else if (a == DBG_HALTS && strb[3:0] == 4'hF) begin
      debug_halts_asked += d[31:0];
    end else if (a == DBG_STEPS && strb[3:0] == 4'hF) begin
      debug_steps_asked += d[31:0];
    end else if (a == DBG_DCSR && strb == 8'hFF) begin
      debug_dcsr = d;
    end else if (a == DBG_DPC && strb == 8'hFF) begin
      debug_dpc = d;
      debug_reported = 1'b1;
    end else if (a == FINISHER && strb[3:0] == 4'hF) begin
      finisher_written = 1'b1;
      finisher_value = d[31:0];
    end else if (a == CLINT && strb[0]) begin
      msip = d[0];
    end else if (a == CLINT + CLINT_MTIMECMP) begin
      mtimecmp = (mtimecmp & ~mask) | (d & mask);
    end else if (a == IRQ_ACK && strb[3:0] != 4'h0) begin
      irq_levels = irq_levels & ~(d & mask);
    end else if (a == UART && strb[0]) begin
      uart_putc(d[7:0]);
    end
  endfunction

  protected function void uart_putc(bit [7:0] c);
    uart_chars++;
    if (c == 8'h0A) begin
      $display("tb: UART: %s", uart_line);
      uart_line = "";
    end else if (c >= 8'h20 && c < 8'h7F) begin
      uart_line = {uart_line, string'(c)};
    end else begin
      uart_line = {uart_line, $sformatf("\\x%02h", c)};
    end
  endfunction

  // Flushes a UART line without a newline at the end of a test.
  function void uart_flush();
    if (uart_line != "") $display("tb: UART: %s", uart_line);
    uart_line = "";
  endfunction
endclass
