// tb_issue_harness: one wh_issue in one configuration with the bench around it.
//
// Every cycle, at the falling clock edge, the harness samples the DUT's outputs, compares
// them with the reference model's expectation, lets the environment build the inputs of
// the cycle (dispatch, wakeups, resolutions, kill, flush, ROB head) and record what
// executes, steps the model with the same inputs, and drives them; the DUT registers them
// at the next rising edge. The phases run in order; each one ends when the program has
// drained. done rises at the end; a failure ends the simulation with $fatal.
module tb_issue_harness #(
  parameter int unsigned CONFIG = 0,
  parameter int unsigned MUL_LATENCY = 3,
  parameter longint unsigned SEED = 64'h1
) (
  input logic clk,
  output logic done
);
  import wh_core_pkg::*;
  import tb_issue_pkg::*;

  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);
  localparam int unsigned W = CFG.decode_width;
  localparam int unsigned N = CFG.iq_entries;

  logic rst_n;

  wh_iq_alloc_if #(.WIDTH(W)) alloc_if ();
  wh_issue_if issue_if ();
  wh_wakeup_if wakeup_if ();
  wh_branch_if branch_if ();
  wh_flush_if flush_if ();
  wh_commit_if #(.WIDTH(W)) commit_if ();
  wh_mop_feedback_if fb_if ();
  wh_perf_if perf_if ();
  wh_csr_status_if csr_if ();

  wh_issue #(
      .CFG        (CFG),
      .MUL_LATENCY(MUL_LATENCY)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_i     (alloc_if),
      .issue_o     (issue_if),
      .wakeup_i    (wakeup_if),
      .branch_i    (branch_if),
      .flush_i     (flush_if),
      .commit_i    (commit_if),
      .feedback_o  (fb_if),
      .perf_o      (perf_if),
      .csr_status_i(csr_if)
  );

  // ---------------------------------------------------------------------------
  // Pin-level drive and sample
  // ---------------------------------------------------------------------------
  task automatic drive(tb_in_t in);
    for (int i = 0; i < int'(W); i++) begin
      alloc_if.valid[i] = in.disp_valid[i];
      alloc_if.entry[i] = in.disp_entry[i];
    end
    alloc_if.pend_tail_valid = in.pend_tail_valid;
    alloc_if.pend_tail = in.pend_tail;
    alloc_if.pend_release = in.pend_release;
    issue_if.div_ready = in.div_ready;
    // The bench dispatches no FP instruction: the FP divide and square-root unit is idle.
    issue_if.fdiv_ready = 1'b1;
    wakeup_if.div_wakeup = in.div_wakeup;
    wakeup_if.fdiv_wakeup = '0;
    wakeup_if.lsu_wakeup = in.lsu_wakeup;
    wakeup_if.ld_resolve = in.ld_resolve;
    wakeup_if.stset_hold = '0;
    for (int k = 0; k < int'(W); k++) wakeup_if.stset_hold[k] = in.stset_hold[k];
    wakeup_if.st_addr = in.st_addr;
    branch_if.resolve[0] = in.resolve[0];
    branch_if.resolve[1] = in.resolve[1];
    branch_if.kill = in.kill;
    branch_if.kill_resolve = '0;
    flush_if.valid = in.flush;
    flush_if.kind = FLUSH_TRAP;
    flush_if.pc = '0;
    flush_if.fence_i = 1'b0;
    flush_if.icache_inval_done = 1'b1;
    commit_if.slot = '0;
    commit_if.ftq_release = 1'b0;
    commit_if.ftq_release_idx = '0;
    commit_if.head = in.head;
    commit_if.head_valid = in.head_valid;
    csr_if.mwhctl = '1;
    csr_if.mwhctl.load_spec_en = in.load_spec_en;
    csr_if.priv = wh_isa_pkg::PRIV_M;
    csr_if.ld_st_priv = wh_isa_pkg::PRIV_M;
    csr_if.sum = 1'b0;
    csr_if.mxr = 1'b0;
    csr_if.satp = '0;
  endtask

  function automatic tb_out_t sample ();
    tb_out_t d;
    d = '{default: '0};
    for (int p = 0; p < TB_PORTS; p++) begin
      d.valid[p] = issue_if.valid[p];
      d.uop[p] = issue_if.uop[p];
      d.ld_spec[p] = issue_if.ld_spec[p];
    end
    // The FP ports P6 and P7 (no FP instruction is dispatched: never valid)
    d.fp_valid = issue_if.valid[NUM_PORTS-1:TB_PORTS];
    d.fp_is_pair = issue_if.fp_is_pair;
    for (int p = 0; p < 2; p++) begin
      d.is_pair[p] = issue_if.is_pair[p];
      d.tail[p] = issue_if.tail[p];
      d.tail_link[p] = issue_if.tail_link[p];
    end
    d.ld_slot = issue_if.ld_slot;
    d.free_count = alloc_if.free_count;
    d.fb_valid = fb_if.valid;
    d.fb_ftq_idx = fb_if.ftq_idx;
    d.fb_ftq_offset = fb_if.ftq_offset;
    d.perf = perf_if.issue;
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  function automatic tb_phase_t base_phase(string name, int unsigned insns);
    tb_phase_t p;
    p.name = name;
    p.insns = insns;
    p.directed = 0;
    p.w_alu = 50;
    p.w_br = 8;
    p.w_jal = 3;
    p.w_mul = 5;
    p.w_div = 2;
    p.w_load = 15;
    p.w_store = 10;
    p.w_csr = 1;
    p.w_amo = 1;
    p.pct_pair = 35;
    p.pct_pair_br = 20;
    p.pct_pair_st = 20;
    p.max_between = 6;
    p.pct_release = 5;
    p.pct_dep = 70;
    p.pct_mispredict = 10;
    p.pct_ld_replay = 15;
    p.pct_io = 2;
    p.flush_per_mille = 2;
    p.pct_disp = 90;
    p.pct_hint = 50;
    p.load_spec_en = 1'b1;
    p.reset_mid = 1'b0;
    return p;
  endfunction

  function automatic tb_phase_t directed_phase(string name, int unsigned dir, int unsigned n,
                                               bit spec);
    tb_phase_t p;
    p = base_phase(name, n);
    p.directed = dir;
    p.pct_mispredict = 0;
    p.pct_ld_replay = 0;
    p.pct_io = 0;
    p.flush_per_mille = 0;
    p.pct_disp = 100;
    p.load_spec_en = spec;
    return p;
  endfunction

  tb_phase_t phases[$];

  initial begin : p_phases
    tb_phase_t p;
    int unsigned chain_n;
    chain_n = (N >= 48) ? 40 : 16;
    phases.push_back(directed_phase("chain of single ALU instructions", 1, chain_n, 1));
    phases.push_back(directed_phase("chain of pairs", 2, chain_n / 2, 1));
    phases.push_back(directed_phase("load to use, speculation on", 3, 8, 1));
    phases.push_back(directed_phase("load to use, speculation off", 3, 8, 0));
    phases.push_back(directed_phase("deadlock breaker, speculation on", 4, 6, 1));
    phases.push_back(directed_phase("deadlock breaker, speculation off", 4, 6, 0));
    phases.push_back(directed_phase("divides and multiplies", 5, 12, 1));
    // A crossing couple (hA, hB, tA, tB) is dispatched as one group of four: the bench places
    // a pending head only as the last instruction of a group whose tail group holds no other
    // pair head, so a narrower dispatch cannot place it, and the phase needs W >= 4.
    if (W >= 4) phases.push_back(directed_phase("crossing pairs", 6, 6, 1));
    p = base_phase("random mix", 9000);
    phases.push_back(p);
    p = base_phase("random, pairs and branches, many kills", 7000);
    p.pct_pair = 60;
    p.w_br = 20;
    p.pct_mispredict = 30;
    phases.push_back(p);
    p = base_phase("random, loads with replays", 7000);
    p.w_load = 40;
    p.pct_ld_replay = 40;
    p.pct_io = 5;
    phases.push_back(p);
    p = base_phase("random, speculation off", 5000);
    p.load_spec_en = 1'b0;
    phases.push_back(p);
    p = base_phase("random, dispatch back-pressure and flushes", 5000);
    p.pct_disp = 30;
    p.flush_per_mille = 15;
    phases.push_back(p);
    p = base_phase("random, reset under traffic", 3000);
    p.reset_mid = 1'b1;
    phases.push_back(p);
  end

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  tb_issue_model model;
  tb_issue_env env;
  tb_in_t in;
  tb_out_t d;
  string msg;
  string cfg_name;
  bit trace;

  function automatic void report_chain(string what, int q[$], int expect_gap, string unit);
    int mn;
    int mx;
    int span;
    mn = 1000;
    mx = 0;
    for (int i = 1; i < q.size(); i++) begin
      if (q[i] - q[i-1] < mn) mn = q[i] - q[i-1];
      if (q[i] - q[i-1] > mx) mx = q[i] - q[i-1];
    end
    span = q[q.size()-1] - q[0];
    $display("%s: %s: %0d %s, interval min %0d max %0d cycles, %0.2f instructions a cycle",
             cfg_name, what, q.size(), unit, mn, mx, real'(q.size() - 1) / real'(span));
    if ((q.size() < 4) || (mn != expect_gap) || (mx != expect_gap)) begin
      $display("TEST FAILED: %s: %s interval is not %0d cycles", cfg_name, what, expect_gap);
      $fatal(1);
    end
  endfunction

  initial begin : p_run
    int unsigned reset_at;
    done = 1'b0;
    trace = $test$plusargs("tb_trace");
    cfg_name = (CONFIG == 0) ? "vision-host" : "bringup-min";
    model = new(N, W, CFG.phys_regs, MUL_LATENCY);
    env = new(cfg_name, W, N, CFG.phys_regs, CFG.rob_entries, CFG.br_checkpoints, MUL_LATENCY,
              SEED);
    in = '{default: '0};
    rst_n = 1'b0;
    drive(in);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    foreach (phases[ph]) begin
      int unsigned cycles;
      int unsigned settle;
      int unsigned splits_before;
      splits_before = model.n_split;
      env.start_phase(phases[ph]);
      cycles = 0;
      settle = 0;
      reset_at = phases[ph].reset_mid ? 600 : 0;
      // After the drain, two more cycles: an entry freed by a flush or kill in the last
      // cycle is counted in free_count one cycle later (scheduler chapter, "Free count").
      while (!env.drained() || (cycles < 4) || (settle < 2)) begin
        settle = env.drained() ? settle + 1 : 0;
        cycles++;
        d = sample();
        msg = model.compare(d);
        if (msg != "") begin
          $display("TEST FAILED: %s cycle %0d phase \"%s\": %s", cfg_name, env.cyc,
                   phases[ph].name, msg);
          $fatal(1);
        end
        env.begin_cycle(d, in);
        if (trace) begin
          for (int p = 0; p < TB_PORTS; p++) begin
            if (d.valid[p]) begin
              $display("%s c%0d RF p%0d rob %0d pair %0b spec %b tail %0d", cfg_name, env.cyc, p,
                       d.uop[p].rob_idx, (p < 2) ? d.is_pair[p] : 1'b0, d.ld_spec[p],
                       d.tail[p%2].rob_idx);
            end
          end
          if (in.ld_resolve.valid) begin
            $display("%s c%0d ld_resolve slot %0d replay %0b", cfg_name, env.cyc,
                     in.ld_resolve.slot, in.ld_resolve.replay);
          end
          if (in.kill.valid) $display("%s c%0d kill tag %0d", cfg_name, env.cyc, in.kill.br_tag);
          if (in.flush) $display("%s c%0d flush", cfg_name, env.cyc);
          if (in.lsu_wakeup.valid)
            $display("%s c%0d lsu_wakeup %0d", cfg_name, env.cyc, in.lsu_wakeup.tag);
          for (int i = 0; i < int'(W); i++) begin
            if (in.disp_valid[i]) begin
              $display({"%s c%0d DS slot %0d rob %0d pair %0b pend %0b ",
                        "src %0d/%0b/%0b %0d/%0b/%0b %0d/%0b/%0b dst %0d"}, cfg_name, env.cyc, i,
                         in.disp_entry[i].head.rob_idx, in.disp_entry[i].is_pair,
                         in.disp_entry[i].pending, in.disp_entry[i].src[0].tag,
                         in.disp_entry[i].src[0].valid, in.disp_entry[i].src[0].ready,
                         in.disp_entry[i].src[1].tag, in.disp_entry[i].src[1].valid,
                         in.disp_entry[i].src[1].ready, in.disp_entry[i].src[2].tag,
                         in.disp_entry[i].src[2].valid, in.disp_entry[i].src[2].ready,
                         in.disp_entry[i].dst_tag);
            end
          end
          if (in.pend_tail_valid)
            $display("%s c%0d pend tail rob %0d", cfg_name, env.cyc, in.pend_tail.tail.rob_idx);
        end
        env.observe(d, in);
        model.step(in);
        if (trace) model.dump($sformatf("%s c%0d", cfg_name, env.cyc));
        drive(in);
        env.end_cycle(in);
        if (env.err != "") begin
          $display("TEST FAILED: %s phase \"%s\": %s", cfg_name, phases[ph].name, env.err);
          $fatal(1);
        end
        if (cycles > 40 * phases[ph].insns + 4000) begin
          $display("TEST FAILED: %s phase \"%s\" did not drain after %0d cycles (%0d in the ROB)",
                   cfg_name, phases[ph].name, cycles, env.rob.size());
          $fatal(1);
        end
        // The DUT registers the inputs at the rising edge; the next cycle starts at the
        // falling edge after it.
        @(negedge clk);
        if ((reset_at != 0) && (cycles == reset_at)) begin
          // Reset under traffic: two cycles of reset, then the program restarts empty
          rst_n = 1'b0;
          in = '{default: '0};
          drive(in);
          repeat (2) @(negedge clk);
          rst_n = 1'b1;
          env.hard_reset();
          model.reset();
          env.gen_left = 500;
        end
      end
      d = sample ();
      if (d.free_count != N) begin
        model.dump("left in the IQ:");
        $display("TEST FAILED: %s phase \"%s\": IQ not empty after the drain", cfg_name,
                 phases[ph].name);
        $fatal(1);
      end
      case (phases[ph].directed)
        1: report_chain("ungrouped dependent chain", env.chain_rf, 2, "instructions");
        2: report_chain("grouped dependent chain", env.chain_ex, 1, "instructions");
        3: begin
          foreach (env.ld_use_dist[i]) begin
            if (env.ld_use_dist[i] != (phases[ph].load_spec_en ? 3 : 5)) begin
              $display("TEST FAILED: %s: load-to-use RF distance %0d", cfg_name,
                       env.ld_use_dist[i]);
              $fatal(1);
            end
          end
          $display("%s: %s: %0d loads, consumer RF %0d cycles after the load's RF", cfg_name,
                   phases[ph].name, env.ld_use_dist.size(),
                   phases[ph].load_spec_en ? 3 : 5);
        end
        4: begin
          // The tail of every pair waits on an I/O load between head and tail, which is
          // performed only at the ROB head: each pair must be split exactly once.
          if (model.n_split - splits_before != phases[ph].insns) begin
            $display("TEST FAILED: %s: %0d splits in \"%s\", expected %0d", cfg_name,
                     model.n_split - splits_before, phases[ph].name, phases[ph].insns);
            $fatal(1);
          end
          $display("%s: %s: %0d pairs split by the deadlock breaker", cfg_name, phases[ph].name,
                   phases[ph].insns);
        end
        6: begin
          // Each pair of a crossing couple waits on the other's MOP tag: both must be split.
          if (model.n_split - splits_before != 2 * phases[ph].insns) begin
            $display("TEST FAILED: %s: %0d splits in \"%s\", expected %0d", cfg_name,
                     model.n_split - splits_before, phases[ph].name, 2 * phases[ph].insns);
            $fatal(1);
          end
          $display("%s: %s: %0d pairs split, every split tail issued", cfg_name,
                   phases[ph].name, 2 * phases[ph].insns);
        end
        default: ;
      endcase
      $display("%s: phase \"%s\" done in %0d cycles", cfg_name, phases[ph].name, cycles);
    end
    env.final_check();
    if (env.err != "") begin
      $display("TEST FAILED: %s", env.err);
      $fatal(1);
    end
    $display("%s: %0d executed, %0d squashed by replays, %0d removed in RF, %0d retired", cfg_name,
             env.n_exec, env.n_squash, env.n_killed_rf, env.n_retired);
    $display("%s: %0d kills, %0d flushes, %0d load replays, %0d I/O loads, %0d divides", cfg_name,
             env.n_kills, env.n_flushes, env.n_ld_replays, env.n_io, env.n_divs);
    $display("%s: %0d store-set holds", cfg_name, env.n_holds);
    if (env.n_holds == 0) begin
      $display("TEST FAILED: %s: no store-set hold was exercised", cfg_name);
      $fatal(1);
    end
    $display({"%s: %0d pairs, %0d pending pairs, %0d releases dispatched; model: %0d ",
              "splits, %0d feedback reports, %0d pending completions, %0d releases"}, cfg_name,
               env.n_pairs_disp, env.n_pend_disp, env.n_rel_disp, model.n_split, model.n_feedback,
               model.n_pend_cpl, model.n_pend_rel);
    $display({"%s: model: %0d grants held for their set, %0d returned to waiting, ",
              "%0d grants cancelled, %0d tails removed by kills"}, cfg_name, model.n_issued_hold,
               model.n_replay_back, model.n_cancel, model.n_tail_kill);
    done = 1'b1;
  end

endmodule
