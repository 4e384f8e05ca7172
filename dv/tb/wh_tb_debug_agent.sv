// wh_tb_debug_agent: the debug module's side of the core's halt protocol (integration
// chapter, Debug). It provides the debug ROM in the I/O region and sends halt requests:
// raise debug_req, wait for debug_halted, release debug_req, then after a few cycles
// set the resume flag that the ROM polls; the ROM restores s0 and executes dret. A halt
// request that the core does not honour, or a resume it does not make, within
// halt_timeout core cycles fails the test. tick() is called every core cycle.
// ROM (DM_HALT_ADDR 0x800, DM_EXCEPTION_ADDR 0x808):
//   0x800 csrw dscratch0, s0     0x80c lw s0, 0x7f0(x0)   (resume flag)
//   0x804 j 0x80c                0x810 beqz s0, 0x80c
//   0x808 j 0x80c                0x814 csrr s0, dscratch0
//                                0x818 dret
class wh_tb_debug_agent;
  localparam bit [11:0] DSCRATCH0_ADDR = 12'h7B2;

  typedef enum int {
    S_IDLE,    // counting down to the next halt request
    S_REQ,     // debug_req high, waiting for debug_halted
    S_HALTED,  // debug_req low, waiting before the resume
    S_RESUME   // resume flag set, waiting for debug_mode to fall
  } state_e;

  virtual wh_tb_debug_if vif;
  wh_tb_io               io;
  wh_tb_status           status;
  wh_tb_rng              rng;
  int unsigned           halt_timeout;
  int unsigned           n_halts;
  protected int unsigned halts_wanted;
  protected int unsigned interval;
  protected state_e      state;
  protected int unsigned count;

  function new(virtual wh_tb_debug_if vif_arg, wh_tb_io io_arg, wh_tb_status status_arg,
               int unsigned seed);
    vif = vif_arg;
    io = io_arg;
    status = status_arg;
    rng = new(64'(seed), 64'hDB6);
    halt_timeout = 20000;
    n_halts = 0;
    interval = 1;
    restart();
    vif.debug_req = 1'b0;
  endfunction

  // The ROM as (address, word) pairs, for the memory agent and the reference model.
  static function void rom(ref bit [63:0] addr[$], ref bit [31:0] word[$]);
    addr = '{64'h800, 64'h804, 64'h808, 64'h80C, 64'h810, 64'h814, 64'h818};
    word = '{
        wh_tb_rv_asm::csr(3'd1, 5'd0, DSCRATCH0_ADDR, 5'd8),
        wh_tb_rv_asm::jal(5'd0, 21'd8),
        wh_tb_rv_asm::jal(5'd0, 21'd4),
        wh_tb_rv_asm::load(3'd2, 5'd8, 5'd0, 12'h7F0),
        wh_tb_rv_asm::b_type(3'd0, 5'd8, 5'd0, -13'sd4),
        wh_tb_rv_asm::csr(3'd2, 5'd8, DSCRATCH0_ADDR, 5'd0),
        wh_tb_rv_asm::dret()
    };
  endfunction

  // Sends `count` halt requests, each 1..max_interval core cycles after the last resume.
  function void schedule(int unsigned halts, int unsigned max_interval);
    halts_wanted = halts;
    interval = max_interval;
    state = S_IDLE;
    count = int'(rng.range(1, 64'(interval)));
  endfunction

  function void restart();
    halts_wanted = 0;
    state = S_IDLE;
    count = 0;
    io.debug_resume = 1'b0;
  endfunction

  function void tick();
    case (state)
      S_IDLE: begin
        vif.cb.debug_req <= 1'b0;
        if (halts_wanted == 0) return;
        if (count > 0) begin
          count--;
          return;
        end
        halts_wanted--;
        vif.cb.debug_req <= 1'b1;
        state = S_REQ;
        count = 0;
      end
      S_REQ: begin
        if (vif.cb.debug_halted) begin
          n_halts++;
          vif.cb.debug_req <= 1'b0;
          state = S_HALTED;
          count = int'(rng.range(4, 40));
        end else if (++count > halt_timeout) begin
          status.fail($sformatf("halt request not honoured within %0d core cycles", halt_timeout));
          vif.cb.debug_req <= 1'b0;
          restart();
        end
      end
      S_HALTED: begin
        if (count > 0) begin
          count--;
          return;
        end
        io.debug_resume = 1'b1;
        state = S_RESUME;
        count = 0;
      end
      default: begin
        if (!vif.cb.debug_mode) begin
          io.debug_resume = 1'b0;
          state = S_IDLE;
          count = int'(rng.range(1, 64'(interval)));
        end else if (++count > halt_timeout) begin
          status.fail($sformatf(
                      "core not resumed within %0d core cycles of the resume flag", halt_timeout));
          restart();
        end
      end
    endcase
  endfunction
endclass
