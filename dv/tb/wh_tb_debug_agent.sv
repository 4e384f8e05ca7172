// wh_tb_debug_agent: the debug module's side of the core's halt protocol (integration
// chapter, Debug). It provides the debug ROM in the I/O region and sends halt requests:
// raise debug_req, wait for debug_halted, release debug_req, then after a few cycles
// set the resume flag that the ROM polls; the ROM restores s0 and executes dret. A halt
// request that the core does not honour, or a resume it does not make, within
// halt_timeout core cycles fails the test. tick() is called every core cycle.
// Scripted halts (script_add): a list of expected debug entries; for each, the ROM
// reports dcsr and dpc and writes the step's tselect, tdata2 and tdata1 (a trigger set
// up in debug mode, so with dmode and the debug-mode action), and the agent checks the
// entry's cause and dpc before it resumes the core. The first step may be a halt held
// through reset (cause 5). Entries the core makes on its own (triggers) are taken as the
// next step.
// The program's requests (wh_tb_io, 0x7B0 and 0x7B8): n halt requests, each 1 to
// PROG_INTERVAL core cycles after the request or the last resume; or a halt request
// followed by n single steps: in the halt (cause 3 expected) the ROM sets dcsr.step, the
// core is resumed at each step entry (cause 4 expected) and the ROM clears dcsr.step in
// the n-th. The ROM reports dcsr in each entry of a step sequence, and an unexpected
// cause fails the test. The counts of resumed halts and of steps are the program's to
// read.
// ROM (DM_HALT_ADDR 0x800, DM_EXCEPTION_ADDR 0x808):
//   0x800 csrw dscratch0, s0     0x838 ld s0, 0x7e8(x0)
//   0x804 j 0x80c                0x83c csrw tdata2, s0
//   0x808 j 0x80c                0x840 ld s0, 0x7f8(x0)
//   0x80c lw s0, 0x7f4(x0)       0x844 csrw tdata1, s0
//         (command)              0x848 j 0x85c
//   0x810 beqz s0, 0x860         0x84c ld s0, 0x7c0(x0)     (dcsr command)
//   0x814 csrr s0, dcsr          0x850 csrc dcsr, s0
//   0x818 sd s0, 0x7d0(x0)       0x854 ld s0, 0x7c8(x0)
//         (report dcsr)          0x858 csrs dcsr, s0
//   0x81c csrr s0, dpc           0x85c sw zero, 0x7f4(x0)   (command done)
//   0x820 sd s0, 0x7d8(x0)       0x860 lw s0, 0x7f0(x0)     (resume flag)
//         (report dpc)           0x864 beqz s0, 0x860
//   0x824 lw s0, 0x7f4(x0)       0x868 csrr s0, dscratch0
//   0x828 andi s0, s0, 2         0x86c dret
//   0x82c bnez s0, 0x84c
//   0x830 ld s0, 0x7e0(x0)
//   0x834 csrw tselect, s0
class wh_tb_debug_agent;
  localparam bit [11:0] DSCRATCH0_ADDR = 12'h7B2;
  localparam bit [11:0] DCSR_ADDR = 12'h7B0;
  localparam bit [11:0] DPC_ADDR = 12'h7B1;
  localparam bit [11:0] TSELECT_ADDR = 12'h7A0;
  localparam bit [11:0] TDATA1_ADDR = 12'h7A1;
  localparam bit [11:0] TDATA2_ADDR = 12'h7A2;
  localparam bit [63:0] ROM_BASE = 64'h800;
  localparam int unsigned ROM_WORDS = 28;
  localparam int unsigned PROG_INTERVAL = 400;
  localparam bit [63:0] DCSR_STEP = 64'h4;
  localparam bit [63:0] ROM_SIZE = 64'(4 * ROM_WORDS);

  // One scripted debug entry: the cause and dpc expected, the trigger written in it
  typedef struct {
    bit [2:0]  cause;
    bit [63:0] dpc;
    bit [63:0] tselect;
    bit [63:0] tdata2;
    bit [63:0] tdata1;
  } step_t;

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
  protected step_t       plan[$];          // the script of every run
  protected bit          plan_reset_halt;
  protected step_t       script[$];        // the steps left in this run
  protected bit          script_reset_halt;
  protected int unsigned cmd_wait;
  int unsigned           n_script_done;
  // The program's requests: halts still to send, steps of the next sequence, steps left in
  // the current one, the cause the current entry must report, and whether the current
  // halt is the program's
  protected int unsigned prog_halts;
  protected int unsigned prog_steps;
  protected int unsigned steps_left;
  protected bit [2:0]    step_cause;
  protected bit          prog_halt;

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
    word = '{
        wh_tb_rv_asm::csr(3'd1, 5'd0, DSCRATCH0_ADDR, 5'd8),
        wh_tb_rv_asm::jal(5'd0, 21'd8),
        wh_tb_rv_asm::jal(5'd0, 21'd4),
        wh_tb_rv_asm::load(3'd2, 5'd8, 5'd0, 12'h7F4),
        wh_tb_rv_asm::b_type(3'd0, 5'd8, 5'd0, 13'd80),
        wh_tb_rv_asm::csr(3'd2, 5'd8, DCSR_ADDR, 5'd0),
        wh_tb_rv_asm::store(3'd3, 5'd0, 5'd8, 12'h7D0),
        wh_tb_rv_asm::csr(3'd2, 5'd8, DPC_ADDR, 5'd0),
        wh_tb_rv_asm::store(3'd3, 5'd0, 5'd8, 12'h7D8),
        wh_tb_rv_asm::load(3'd2, 5'd8, 5'd0, 12'h7F4),
        wh_tb_rv_asm::andi(5'd8, 5'd8, 12'd2),
        wh_tb_rv_asm::b_type(3'd1, 5'd8, 5'd0, 13'd32),
        wh_tb_rv_asm::load(3'd3, 5'd8, 5'd0, 12'h7E0),
        wh_tb_rv_asm::csr(3'd1, 5'd0, TSELECT_ADDR, 5'd8),
        wh_tb_rv_asm::load(3'd3, 5'd8, 5'd0, 12'h7E8),
        wh_tb_rv_asm::csr(3'd1, 5'd0, TDATA2_ADDR, 5'd8),
        wh_tb_rv_asm::load(3'd3, 5'd8, 5'd0, 12'h7F8),
        wh_tb_rv_asm::csr(3'd1, 5'd0, TDATA1_ADDR, 5'd8),
        wh_tb_rv_asm::jal(5'd0, 21'd20),
        wh_tb_rv_asm::load(3'd3, 5'd8, 5'd0, 12'h7C0),
        wh_tb_rv_asm::csr(3'd3, 5'd0, DCSR_ADDR, 5'd8),
        wh_tb_rv_asm::load(3'd3, 5'd8, 5'd0, 12'h7C8),
        wh_tb_rv_asm::csr(3'd2, 5'd0, DCSR_ADDR, 5'd8),
        wh_tb_rv_asm::store(3'd2, 5'd0, 5'd0, 12'h7F4),
        wh_tb_rv_asm::load(3'd2, 5'd8, 5'd0, 12'h7F0),
        wh_tb_rv_asm::b_type(3'd0, 5'd8, 5'd0, -13'sd4),
        wh_tb_rv_asm::csr(3'd2, 5'd8, DSCRATCH0_ADDR, 5'd0),
        wh_tb_rv_asm::dret()
    };
    if (word.size() != int'(ROM_WORDS))
      $fatal(1, "debug ROM: %0d words, ROM_WORDS is %0d", word.size(), ROM_WORDS);
    addr.delete();
    foreach (word[i]) addr.push_back(ROM_BASE + 64'(4 * i));
  endfunction

  // Adds a scripted debug entry (see the header) to the script of every following run;
  // script_hold_reset makes the first entry a halt request held through reset.
  function void script_add(bit [2:0] cause, bit [63:0] dpc, bit [63:0] tselect, bit [63:0] tdata2,
                           bit [63:0] tdata1);
    step_t s;
    s.cause = cause;
    s.dpc = dpc;
    s.tselect = tselect;
    s.tdata2 = tdata2;
    s.tdata1 = tdata1;
    plan.push_back(s);
  endfunction

  function void script_hold_reset();
    plan_reset_halt = 1'b1;
  endfunction

  function int unsigned script_left();
    return script.size();
  endfunction

  // A scripted entry: command the ROM with the step's trigger; check its report
  protected function void script_enter();
    io.debug_tselect = script[0].tselect;
    io.debug_tdata2 = script[0].tdata2;
    io.debug_tdata1 = script[0].tdata1;
    io.debug_reported = 1'b0;
    io.debug_cmd = 1'b1;
  endfunction

  // An entry of a step sequence: the ROM reports dcsr and dpc and sets dcsr.step, or
  // clears it in the last step
  protected function void step_enter(bit [2:0] cause);
    step_cause = cause;
    io.debug_tselect = '0;
    io.debug_tdata2 = '0;
    io.debug_tdata1 = '0;
    io.debug_dcsr_clear = steps_left == 0 ? DCSR_STEP : '0;
    io.debug_dcsr_set = steps_left == 0 ? '0 : DCSR_STEP;
    io.debug_reported = 1'b0;
    io.debug_cmd_dcsr = 1'b1;
    io.debug_cmd = 1'b1;
  endfunction

  protected function void step_check();
    if (io.debug_dcsr[8:6] != step_cause) begin
      status.fail($sformatf(
                  "debug entry of a step sequence (%0d steps left): dcsr.cause %0d, expected %0d",
                  steps_left,
                  io.debug_dcsr[8:6],
                  step_cause
                  ));
    end
  endfunction

  // Takes the program's requests (wh_tb_io) once no random halts are scheduled
  protected function void take_requests();
    if (halts_wanted != 0 || (io.debug_halts_asked == 0 && io.debug_steps_asked == 0)) return;
    if (prog_halts == 0 && prog_steps == 0) count = int'(rng.range(1, 64'(PROG_INTERVAL)));
    prog_halts += io.debug_halts_asked;
    prog_steps += io.debug_steps_asked;
    io.debug_halts_asked = 0;
    io.debug_steps_asked = 0;
  endfunction

  protected function void script_check();
    step_t s;
    s = script.pop_front();
    n_script_done++;
    if (io.debug_dcsr[8:6] != s.cause || io.debug_dpc != s.dpc) begin
      status.fail($sformatf(
                  "debug entry %0d: dcsr.cause %0d dpc 0x%h, expected %0d 0x%h",
                  n_script_done,
                  io.debug_dcsr[8:6],
                  io.debug_dpc,
                  s.cause,
                  s.dpc
                  ));
    end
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
    script = plan;
    script_reset_halt = plan_reset_halt;
    n_script_done = 0;
    cmd_wait = 0;
    prog_halts = 0;
    prog_steps = 0;
    steps_left = 0;
    step_cause = '0;
    prog_halt = 1'b0;
    // Called with the resets asserted: the halt request (driven in S_REQ through the
    // clocking block, like every other drive of it) is then held through the reset
    if (plan_reset_halt) begin
      state = S_REQ;
    end
  endfunction

  function void tick();
    case (state)
      S_IDLE: begin
        vif.cb.debug_req <= 1'b0;
        // An entry the core made itself (a trigger) is the next scripted step
        if (script.size() > 0 && vif.cb.debug_halted) begin
          script_enter();
          state = S_HALTED;
          count = 0;
          return;
        end
        // A step entry of the program's step sequence
        if (steps_left > 0 && vif.cb.debug_halted) begin
          steps_left--;
          io.debug_steps_done++;
          step_enter(3'd4);
          state = S_HALTED;
          count = 0;
          return;
        end
        take_requests();
        if (halts_wanted == 0 && prog_halts == 0 && prog_steps == 0) return;
        if (count > 0) begin
          count--;
          return;
        end
        if (halts_wanted > 0) begin
          halts_wanted--;
        end else begin
          prog_halt = 1'b1;
          if (prog_halts > 0) begin
            prog_halts--;
          end else begin
            steps_left = prog_steps;
            prog_steps = 0;
          end
        end
        vif.cb.debug_req <= 1'b1;
        state = S_REQ;
        count = 0;
      end
      S_REQ: begin
        vif.cb.debug_req <= 1'b1;
        if (vif.cb.debug_halted) begin
          n_halts++;
          vif.cb.debug_req <= 1'b0;
          state = S_HALTED;
          count = int'(rng.range(4, 40));
          if (script_reset_halt) begin
            script_reset_halt = 1'b0;
            script_enter();
            count = 0;
          end else if (steps_left > 0) begin
            step_enter(3'd3);
          end
        end else if (++count > halt_timeout) begin
          status.fail($sformatf("halt request not honoured within %0d core cycles", halt_timeout));
          vif.cb.debug_req <= 1'b0;
          restart();
        end
      end
      S_HALTED: begin
        // A scripted entry resumes once the ROM has reported and written the trigger
        if (io.debug_cmd) begin
          if (++cmd_wait > halt_timeout) begin
            status.fail("the debug ROM did not complete its command");
            plan.delete();
            plan_reset_halt = 1'b0;
            restart();
          end
          return;
        end
        cmd_wait = 0;
        if (count > 0) begin
          count--;
          return;
        end
        if (io.debug_reported) begin
          io.debug_reported = 1'b0;
          if (prog_halt) step_check();
          else script_check();
        end
        io.debug_resume = 1'b1;
        state = S_RESUME;
        count = 0;
      end
      default: begin
        if (!vif.cb.debug_mode) begin
          io.debug_resume = 1'b0;
          state = S_IDLE;
          if (prog_halt) begin
            // The program's halt or step sequence ends with this resume unless steps are left
            if (steps_left == 0) begin
              prog_halt = 1'b0;
              io.debug_halts_done++;
            end
            count = int'(rng.range(1, 64'(PROG_INTERVAL)));
          end else begin
            count = int'(rng.range(1, 64'(interval)));
          end
        end else if (++count > halt_timeout) begin
          status.fail($sformatf(
                      "core not resumed within %0d core cycles of the resume flag", halt_timeout));
          restart();
        end
      end
    endcase
  endfunction
endclass
