// wh_tb_test_random: a constrained-random RV64IMAC stream on a fixed seed (+seed),
// written as a program image into the memory agent and checked by the reference model
// on every record. The stream (wh_tb_rand_priv and its parents) holds loops, calls,
// indirect jumps, pairs, memory patterns, atomics and rewritten code, in M-, S- or
// U-mode (+rand_priv; S and U under Sv39 with random page tables). +rand_stress adds
// AXI back-pressure on every channel, latency jitter, out-of-order completion with
// beat interleaving and error responses (error lines in cacheable memory and in the
// scratch I/O registers, reached by loads and uncached accesses that then take precise
// access faults); +rand_traps adds ecall, ebreak, illegal and misaligned instructions
// and the fault segments; +rand_irq interrupts from the interrupt agent; +rand_debug
// halt requests. At the end the data region, the call stack and the conflict area in
// memory (after the epilogue's fence.i has cleaned the D-cache) must equal the model's.
// +dump_hex=<file> writes the generated image (objcopy -O verilog format), e.g. for the
// model's standalone harness. +axi_violations: the slave agent breaks the AXI protocol
// on purpose (wh_tb_axi_violation), the program takes the bus-error interrupt, and
// every kind must have been injected and reported in mwhbuserr.
class wh_tb_test_random extends wh_tb_test_base;
  wh_tb_rand_cfg    rc;
  wh_tb_rand_priv   st;
  wh_tb_mem         image;

  function new(wh_tb_env env);
    super.new(env);
  endfunction

  // Randomizes the settings and the stream, declares the error regions and writes the
  // image into the memory agent (kept in `image` for a second run).
  function bit build_stimulus(bit reset_test);
    bit [63:0] line;
    bit [1:0]  resp;
    wh_tb_err_region r;
    string     path;
    process::self().srandom(cfg.seed);
    rc = new();
    rc.stress = cfg.rand_stress;
    rc.irq = cfg.rand_irq;
    rc.debug = cfg.rand_debug;
    rc.reset_test = reset_test;
    if (rc.randomize() == 0) begin
      fail("randomize() of the random-test settings failed");
      return 1'b0;
    end
    st = new();
    st.n_insns = cfg.rand_insns;
    st.io_access = 1'b1;
    st.err_loads = cfg.rand_stress || cfg.axi_violations;
    st.buserr_irq = cfg.axi_violations;
    st.traps = cfg.rand_traps || cfg.rand_stress;
    st.irq = cfg.rand_irq;
    st.structured = !cfg.rand_flat;
    st.lean = !cfg.rand_flat;  // the flat stream (AXI violations) keeps its error-load rate
    case (cfg.rand_priv)
      "m": st.priv = 2'd3;
      "s": st.priv = 2'd1;
      "u": st.priv = 2'd0;
      default: begin
        case ($urandom_range(
            2, 0
        ))
          0: st.priv = 2'd3;
          1: st.priv = 2'd1;
          default: st.priv = 2'd0;
        endcase
      end
    endcase
    if (cfg.rand_flat) st.priv = 2'd3;
    if (st.randomize() == 0) begin
      fail("randomize() of the instruction stream failed");
      return 1'b0;
    end
    rc.print();
    st.print();
    if (rc.stress) begin
      cfg.bp_ar = rc.bp_ar;
      cfg.bp_aw = rc.bp_aw;
      cfg.bp_w = rc.bp_w;
      cfg.gap_r = rc.gap_r;
      cfg.gap_b = rc.gap_b;
      cfg.mem_jitter = rc.jitter;
      cfg.mem_ooo = rc.ooo;
      cfg.mem_interleave = rc.interleave;
      resp = rc.err_slverr ? wh_tb_err_region::RESP_SLVERR : wh_tb_err_region::RESP_DECERR;
      for (int i = 0; i < int'(rc.n_err_lines); i++) begin
        line = wh_tb_rand_stream::ERR_BASE + 64'($urandom_range(63, 0)) * 64;
        r = new(line, 64, resp);
        env.add_error_region(r);
      end
      r = new(
          wh_tb_rand_stream::IO_BASE + wh_tb_rand_stream::IO_ERR_OFFSET,
          wh_tb_rand_stream::IO_SIZE - wh_tb_rand_stream::IO_ERR_OFFSET,
          resp
      );
      env.add_error_region(r);
      cfg.print();
    end
    if (cfg.axi_violations) begin
      // Lines of the error area whose reads break RLAST (early or missing): the reads
      // fail, so the model takes access faults there
      for (int i = 0; i < 8; i++) begin
        line = wh_tb_rand_stream::ERR_BASE + 64'($urandom_range(63, 0)) * 64;
        r = new(line, 64, wh_tb_err_region::RESP_SLVERR);
        r.rlast_break = (i % 2 == 0) ? wh_tb_axi_violation::C_RLAST_EARLY :
            wh_tb_axi_violation::C_RLAST_MISSING;
        env.add_error_region(r);
      end
    end
    // The machine and supervisor trap handlers: a run that retires only there is a
    // livelock (wh_tb_watchdog)
    env.sb.add_handler_range(wh_tb_rand_stream::HANDLER,
                             wh_tb_rand_stream::PROLOGUE - wh_tb_rand_stream::HANDLER);
    env.mem.clear();
    env.install_rom();
    if (!st.write_image(env.mem)) begin
      fail(st.gen_error);
      return 1'b0;
    end
    image = new();
    image.copy_from(env.mem);
    if ($value$plusargs("dump_hex=%s", path)) begin
      if (!env.mem.write_hex(path)) begin
        fail($sformatf("cannot write '%s'", path));
        return 1'b0;
      end
      $display("tb: image written to %s", path);
    end
    return 1'b1;
  endfunction

  // After a run: the data region, the call stack and the conflict area in memory equal
  // the model's.
  protected function void check_memory();
    bit [63:0] base[3];
    bit [63:0] size[3];
    bit [63:0] d;
    bit [63:0] m;
    base = '{wh_tb_rand_stream::DATA_BASE, wh_tb_rand_stream::STACK_BASE,
             wh_tb_rand_stream::CONFLICT_BASE};
    size = '{wh_tb_rand_stream::DATA_SIZE, wh_tb_rand_stream::STACK_SIZE,
             64'(wh_tb_rand_stream::CONFLICT_PAGES) * 4096};
    foreach (base[r]) begin
      for (bit [63:0] a = base[r]; a < base[r] + size[r]; a += 8) begin
        d = env.mem.read(a, 8);
        m = env.model.read_mem(a, 8);
        if (d != m) begin
          fail($sformatf("memory at 0x%010h holds 0x%016h after the run, the model 0x%016h", a, d, m
               ));
          return;
        end
      end
    end
    $display("tb: data region, call stack and conflict area in memory equal the model's");
  endfunction

  function void start_agents();
    if (rc.irq) begin
      env.irq.start_random(
          wh_tb_irq_agent::MIP_MSI | wh_tb_irq_agent::MIP_MTI |
                           wh_tb_irq_agent::MIP_SEI | wh_tb_irq_agent::MIP_MEI,
          rc.irq_interval);
    end
    if (rc.debug) env.debug.schedule(rc.n_halts, rc.halt_interval);
  endfunction

  task run();
    if (!build_stimulus(1'b0)) return;
    env.load_model_from_mem();
    env.start_run("", cfg.commit_log);
    start_agents();
    env.wait_end();
    if (!env.status.failed) check_memory();
    if (!env.status.failed && env.slave.viol.check() != "") begin
      fail({"AXI violations: ", env.slave.viol.check()});
    end
  endtask
endclass
