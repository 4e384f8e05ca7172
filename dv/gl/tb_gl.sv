// tb_gl: gate-level bench of wh_core (make gl), for Icarus Verilog. It runs the synthesized
// netlist of bringup-min with the ASAP7 standard-cell models and the project's RAM macro
// models, started from X (Icarus starts every net and flop at X; nothing is initialised):
// - X check: from the first core (system) clock edge after the core (system) reset is
//   released, every control output of the core must be known at each edge: the AXI
//   valid and ready outputs, and while a valid is high the channel's ID, address, length,
//   size, burst and last; the trace port's valid, retire count and trap valid; the debug
//   status outputs. The first unknown one fails the test.
// - Program: a directed program (+hex=<image>, an objcopy -O verilog image moved down by
//   RAM_BASE) runs from boot_addr; the test passes when the program writes the test
//   finisher's pass value, and fails on its fail value or after +max_cycles core cycles.
// The AXI slave is minimal: one read and one write burst at a time, data RAM_BYTES from
//   RAM_BASE (0 where the image writes nothing, as in the RTL bench), a fixed latency of
//   +mem_latency system clock cycles [4]; I/O reads return zero except the finisher, I/O
//   writes other than the finisher's are dropped. No protocol check (the RTL benches do).
//   Interrupts, debug request, test enable low, mtime 0. Clocks: core 400, system 250 MHz.
// +commit_log=<file> writes the trace port's records in the project's commit log text
//   format (one line per retired instruction, then the cycle's trap line), as the RTL bench
//   does, for dv/gl/run_gl.sh to compare with the RTL's log of the same program.
// +dump=<file.vcd> writes the core's top-level nets for diagnosis (below).
`timescale 1ns / 1ps
module tb_gl;
  localparam longint unsigned RAM_BASE = 64'h8000_0000;
  localparam int unsigned RAM_BYTES = 256 * 1024;
  localparam longint unsigned FINISHER = 64'h0010_0000;
  localparam int unsigned W = 2;  // trace slots of bringup-min

  reg core_clk = 1'b0;
  reg sys_clk = 1'b0;
  reg core_rst_n = 1'b0;
  reg sys_rst_n = 1'b0;
  always #1.25 core_clk = ~core_clk;
  initial begin
    #0.7;
    forever #2 sys_clk = ~sys_clk;
  end

  // AXI
  wire [3:0] awid;
  wire [39:0] awaddr;
  wire [7:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire awlock;
  wire [3:0] awcache;
  wire [2:0] awprot;
  wire [3:0] awqos;
  wire awvalid;
  reg awready;
  wire [127:0] wdata;
  wire [15:0] wstrb;
  wire wlast;
  wire wvalid;
  reg wready;
  reg [3:0] bid;
  reg [1:0] bresp;
  reg bvalid;
  wire bready;
  wire [3:0] arid;
  wire [39:0] araddr;
  wire [7:0] arlen;
  wire [2:0] arsize;
  wire [1:0] arburst;
  wire arlock;
  wire [3:0] arcache;
  wire [2:0] arprot;
  wire [3:0] arqos;
  wire arvalid;
  reg arready;
  reg [3:0] rid;
  reg [127:0] rdata;
  reg [1:0] rresp;
  reg rlast;
  reg rvalid;
  wire rready;
  // Debug and trace
  wire debug_mode;
  wire debug_halted;
  wire [W-1:0] trace_valid;
  wire [2:0] trace_retire_count;
  wire [W*64-1:0] trace_pc;
  wire [W*32-1:0] trace_insn;
  wire [W-1:0] trace_rd_valid;
  wire [W-1:0] trace_rd_fp;
  wire [W*5-1:0] trace_rd;
  wire [W*64-1:0] trace_rd_data;
  wire [1:0] trace_priv;
  wire trace_trap_valid;
  wire trace_trap_interrupt;
  wire trace_trap_debug;
  wire [63:0] trace_trap_cause;
  wire [63:0] trace_trap_tval;
  wire [63:0] trace_trap_epc;
  wire [1:0] trace_trap_priv;

  wh_core u_dut (
      .core_clk            (core_clk),
      .core_rst_n          (core_rst_n),
      .sys_clk             (sys_clk),
      .sys_rst_n           (sys_rst_n),
      .m_axi_awid          (awid),
      .m_axi_awaddr        (awaddr),
      .m_axi_awlen         (awlen),
      .m_axi_awsize        (awsize),
      .m_axi_awburst       (awburst),
      .m_axi_awlock        (awlock),
      .m_axi_awcache       (awcache),
      .m_axi_awprot        (awprot),
      .m_axi_awqos         (awqos),
      .m_axi_awvalid       (awvalid),
      .m_axi_awready       (awready),
      .m_axi_wdata         (wdata),
      .m_axi_wstrb         (wstrb),
      .m_axi_wlast         (wlast),
      .m_axi_wvalid        (wvalid),
      .m_axi_wready        (wready),
      .m_axi_bid           (bid),
      .m_axi_bresp         (bresp),
      .m_axi_bvalid        (bvalid),
      .m_axi_bready        (bready),
      .m_axi_arid          (arid),
      .m_axi_araddr        (araddr),
      .m_axi_arlen         (arlen),
      .m_axi_arsize        (arsize),
      .m_axi_arburst       (arburst),
      .m_axi_arlock        (arlock),
      .m_axi_arcache       (arcache),
      .m_axi_arprot        (arprot),
      .m_axi_arqos         (arqos),
      .m_axi_arvalid       (arvalid),
      .m_axi_arready       (arready),
      .m_axi_rid           (rid),
      .m_axi_rdata         (rdata),
      .m_axi_rresp         (rresp),
      .m_axi_rlast         (rlast),
      .m_axi_rvalid        (rvalid),
      .m_axi_rready        (rready),
      .irq_m_ext           (1'b0),
      .irq_s_ext           (1'b0),
      .irq_m_timer         (1'b0),
      .irq_m_soft          (1'b0),
      .mtime               (64'd0),
      .boot_addr           (RAM_BASE),
      .hart_id             (64'd0),
      .debug_req           (1'b0),
      .debug_mode          (debug_mode),
      .debug_halted        (debug_halted),
      .trace_valid         (trace_valid),
      .trace_retire_count  (trace_retire_count),
      .trace_pc            (trace_pc),
      .trace_insn          (trace_insn),
      .trace_rd_valid      (trace_rd_valid),
      .trace_rd_fp         (trace_rd_fp),
      .trace_rd            (trace_rd),
      .trace_rd_data       (trace_rd_data),
      .trace_priv          (trace_priv),
      .trace_trap_valid    (trace_trap_valid),
      .trace_trap_interrupt(trace_trap_interrupt),
      .trace_trap_debug    (trace_trap_debug),
      .trace_trap_cause    (trace_trap_cause),
      .trace_trap_tval     (trace_trap_tval),
      .trace_trap_epc      (trace_trap_epc),
      .trace_trap_priv     (trace_trap_priv),
      .test_en             (1'b0)
  );

  // ---------------------------------------------------------------------------
  // Test control: reset, cycle limit, verdict
  // ---------------------------------------------------------------------------
  reg [7:0] mem[RAM_BYTES];
  longint unsigned core_cycles = 0;
  longint unsigned max_cycles = 200000;
  longint unsigned retired = 0;
  int unsigned mem_latency = 4;
  reg core_out = 1'b0;  // core reset released: core-domain outputs checked
  reg sys_out = 1'b0;  // system reset released: AXI outputs checked
  reg [1023:0] hex;
  reg [1023:0] commit_log;
  integer log_fd = 0;  // commit log file (+commit_log), 0 when none

  task automatic finish(input bit pass, input string why);
    $display("tb_gl: %0d core cycles, %0d instructions retired", core_cycles, retired);
    if (log_fd != 0) $fclose(log_fd);
    if (pass) $display("TEST PASSED");
    else $display("TEST FAILED: %0s", why);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("hex=%s", hex)) begin
      $display("TEST FAILED: no +hex=<image>");
      $finish;
    end
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("mem_latency=%d", mem_latency));
    // The bench memory is not part of the core: bytes outside the image are 0, not unknown
    foreach (mem[i]) mem[i] = 8'd0;
    $readmemh(hex, mem);
    // Both resets held for 10 system clock cycles from time 0, then released
    repeat (10) @(posedge sys_clk);
    #0.3 sys_rst_n = 1'b1;
    repeat (3) @(posedge sys_clk);
    #0.3 core_rst_n = 1'b1;
  end

  always @(posedge core_clk) begin
    core_cycles <= core_cycles + 1;
    if (core_rst_n) core_out <= 1'b1;
    if (core_cycles >= max_cycles) finish(1'b0, "cycle limit reached");
    if (core_out && trace_retire_count !== 3'bx) retired <= retired + trace_retire_count;
    // Progress, written out at once: a gate-level run of the whole core is slow
    if (core_cycles % 1000 == 0) begin
      $display("tb_gl: cycle %0d, %0d instructions retired", core_cycles, retired);
      $fflush;
    end
  end

  // Commit log: sampled at the falling core clock edge, between the trace registers' edges
  initial begin
    if ($value$plusargs("commit_log=%s", commit_log)) begin
      log_fd = $fopen(commit_log, "w");
      if (log_fd == 0) begin
        $display("TEST FAILED: cannot open commit log %0s for writing", commit_log);
        $finish;
      end
    end
  end

  always @(negedge core_clk) begin
    if (core_out && log_fd != 0) begin
      for (int s = 0; s < W; s++) begin
        if (trace_valid[s] === 1'b1) begin
          $fwrite(log_fd, "core   0: %0d 0x%016h (0x%08h)", trace_priv, trace_pc[64*s+:64],
                  trace_insn[32*s+:32]);
          if (trace_rd_valid[s] === 1'b1) begin
            $fwrite(log_fd, " %s", trace_rd_fp[s] ? "f" : "x");
            if (trace_rd[5*s+:5] < 5'd10) $fwrite(log_fd, " ");
            $fwrite(log_fd, "%0d 0x%016h", trace_rd[5*s+:5], trace_rd_data[64*s+:64]);
          end
          $fwrite(log_fd, "\n");
        end
      end
      if (trace_trap_valid === 1'b1)
        $fwrite(
            log_fd,
            "core   0: trap cause 0x%016h epc 0x%016h tval 0x%016h\n",
            trace_trap_cause,
            trace_trap_epc,
            trace_trap_tval
        );
    end
  end

  // Diagnosis: +dump=<file.vcd> writes the nets of the core's top level and the ports of its
  // units (two levels of hierarchy in a hierarchical netlist) from time 0 up to
  // +dump_cycles core cycles [100], to find the unit whose output turns unknown first.
  reg [1023:0] dump_file;
  longint unsigned dump_cycles = 100;
  initial begin
    if ($value$plusargs("dump=%s", dump_file)) begin
      void'($value$plusargs("dump_cycles=%d", dump_cycles));
      $dumpfile(dump_file);
      $dumpvars(2, u_dut);
      wait (core_cycles >= dump_cycles);
      $dumpoff;
      $dumpflush;
    end
  end
  always @(posedge sys_clk) if (sys_rst_n) sys_out <= 1'b1;

  // ---------------------------------------------------------------------------
  // X check of the control outputs
  // ---------------------------------------------------------------------------
  always @(posedge core_clk) begin
    if (core_out) begin
      if (^trace_valid === 1'bx) finish(1'b0, "X on trace_valid");
      if (^trace_retire_count === 1'bx) finish(1'b0, "X on trace_retire_count");
      if (trace_trap_valid === 1'bx) finish(1'b0, "X on trace_trap_valid");
      if (debug_mode === 1'bx) finish(1'b0, "X on debug_mode");
      if (debug_halted === 1'bx) finish(1'b0, "X on debug_halted");
      if (^trace_priv === 1'bx) finish(1'b0, "X on trace_priv");
    end
  end

  always @(posedge sys_clk) begin
    if (sys_out) begin
      if (arvalid === 1'bx) finish(1'b0, "X on m_axi_arvalid");
      if (awvalid === 1'bx) finish(1'b0, "X on m_axi_awvalid");
      if (wvalid === 1'bx) finish(1'b0, "X on m_axi_wvalid");
      if (rready === 1'bx) finish(1'b0, "X on m_axi_rready");
      if (bready === 1'bx) finish(1'b0, "X on m_axi_bready");
      if (arvalid && ^{arid, araddr, arlen, arsize, arburst} === 1'bx)
        finish(1'b0, $sformatf(
               "X on the AR channel while m_axi_arvalid: id %h addr %h len %h size %h burst %h",
               arid,
               araddr,
               arlen,
               arsize,
               arburst
               ));
      if (awvalid && ^{awid, awaddr, awlen, awsize, awburst} === 1'bx)
        finish(1'b0, $sformatf(
               "X on the AW channel while m_axi_awvalid: id %h addr %h len %h size %h burst %h",
               awid,
               awaddr,
               awlen,
               awsize,
               awburst
               ));
      if (wvalid && ^{wlast, wstrb} === 1'bx)
        finish(1'b0, $sformatf(
               "X on the W channel while m_axi_wvalid: last %b strb %h", wlast, wstrb));
    end
  end

  // ---------------------------------------------------------------------------
  // AXI slave: one read burst and one write burst at a time
  // ---------------------------------------------------------------------------
  function automatic bit in_ram(input longint unsigned a);
    return a >= RAM_BASE && a < RAM_BASE + RAM_BYTES;
  endfunction

  reg rd_busy = 1'b0;
  reg [39:0] rd_addr;
  reg [7:0] rd_left;
  int unsigned rd_wait;

  always @(posedge sys_clk) begin
    if (!sys_rst_n) begin
      arready <= 1'b0;
      rvalid <= 1'b0;
      rd_busy <= 1'b0;
      rlast <= 1'b0;
      rresp <= 2'd0;
      rid <= 4'd0;
      rdata <= '0;
    end else if (!rd_busy) begin
      arready <= 1'b1;
      if (arvalid && arready) begin
        arready <= 1'b0;
        rd_busy <= 1'b1;
        rid <= arid;
        rd_addr <= {araddr[39:4], 4'd0};
        rd_left <= arlen;
        rd_wait <= mem_latency;
      end
    end else if (rd_wait != 0) begin
      rd_wait <= rd_wait - 1;
    end else if (!rvalid || rready) begin
      if (rvalid && rlast) begin
        rvalid <= 1'b0;
        rd_busy <= 1'b0;
      end else begin
        for (int b = 0; b < 16; b++) begin
          rdata[8*b+:8] <= in_ram(rd_addr + b) ? mem[rd_addr+b-RAM_BASE] : 8'd0;
        end
        rresp <= 2'd0;
        rlast <= rd_left == 0;
        rvalid <= 1'b1;
        rd_addr <= rd_addr + 16;
        rd_left <= rd_left - 1;
      end
    end
  end

  reg wr_busy = 1'b0;
  reg [39:0] wr_addr;

  always @(posedge sys_clk) begin
    if (!sys_rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= 4'd0;
      bresp <= 2'd0;
      wr_busy <= 1'b0;
    end else if (!wr_busy) begin
      awready <= 1'b1;
      if (awvalid && awready) begin
        awready <= 1'b0;
        wready <= 1'b1;
        wr_busy <= 1'b1;
        bid <= awid;
        wr_addr <= {awaddr[39:4], 4'd0};
      end
    end else if (wready && wvalid) begin
      for (int b = 0; b < 16; b++) begin
        if (wstrb[b] && in_ram(wr_addr + b)) mem[wr_addr+b-RAM_BASE] <= wdata[8*b+:8];
      end
      if (wr_addr == FINISHER && wstrb[3:0] == 4'hF) begin
        if (wdata[15:0] == 16'h5555) finish(1'b1, "");
        else finish(1'b0, "the program wrote a fail value to the finisher");
      end
      wr_addr <= wr_addr + 16;
      if (wlast) begin
        wready <= 1'b0;
        bvalid <= 1'b1;
      end
    end else if (bvalid && bready) begin
      bvalid <= 1'b0;
      wr_busy <= 1'b0;
    end
  end
endmodule
