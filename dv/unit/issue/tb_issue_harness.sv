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
  parameter int unsigned FMA_LATENCY = 4,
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
      .MUL_LATENCY(MUL_LATENCY),
      .FMA_LATENCY(FMA_LATENCY)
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
  // The inputs are driven with nonblocking assignments: the DUT's combinational logic then
  // only reads variables written in the NBA region, and Verilator evaluates it there alone
  // (a blocking drive from this process makes it build a second copy for the active region).
  task automatic drive(tb_in_t in);
    stset_hold_t [wh_cfg_pkg::MAX_DECODE_WIDTH-1:0] stset_hold;
    wh_isa_pkg::mwhctl_t mwhctl;
    for (int i = 0; i < int'(W); i++) begin
      alloc_if.valid[i] <= in.disp_valid[i];
      alloc_if.entry[i] <= in.disp_entry[i];
    end
    alloc_if.pend_tail_valid <= in.pend_tail_valid;
    alloc_if.pend_tail <= in.pend_tail;
    alloc_if.pend_release <= in.pend_release;
    issue_if.div_ready <= in.div_ready;
    issue_if.fdiv_ready <= in.fdiv_ready;
    wakeup_if.div_wakeup <= in.div_wakeup;
    wakeup_if.fdiv_wakeup <= in.fdiv_wakeup;
    wakeup_if.lsu_wakeup <= in.lsu_wakeup;
    wakeup_if.ld_resolve <= in.ld_resolve;
    stset_hold = '0;
    for (int k = 0; k < int'(W); k++) stset_hold[k] = in.stset_hold[k];
    wakeup_if.stset_hold <= stset_hold;
    wakeup_if.st_addr <= in.st_addr;
    branch_if.resolve[0] <= in.resolve[0];
    branch_if.resolve[1] <= in.resolve[1];
    branch_if.kill <= in.kill;
    branch_if.kill_resolve <= '0;
    flush_if.valid <= in.flush;
    flush_if.kind <= FLUSH_TRAP;
    flush_if.pc <= '0;
    flush_if.fence_i <= 1'b0;
    flush_if.icache_inval_done <= 1'b1;
    commit_if.slot <= '0;
    commit_if.ftq_release <= 1'b0;
    commit_if.ftq_release_idx <= '0;
    commit_if.head <= in.head;
    commit_if.head_valid <= in.head_valid;
    mwhctl = '1;
    mwhctl.load_spec_en = in.load_spec_en;
    csr_if.mwhctl <= mwhctl;
    csr_if.priv <= wh_isa_pkg::PRIV_M;
    csr_if.ld_st_priv <= wh_isa_pkg::PRIV_M;
    {csr_if.sum, csr_if.mxr} <= 2'b00;
    csr_if.satp <= '0;
  endtask

  function automatic tb_out_t sample ();
    tb_out_t d;
    d = '{default: '0};
    for (int p = 0; p < TB_PORTS; p++) begin
      d.valid[p] = issue_if.valid[p];
      d.uop[p] = issue_if.uop[p];
      d.ld_spec[p] = issue_if.ld_spec[p];
    end
    d.fp_is_pair = issue_if.fp_is_pair;
    for (int p = 0; p < 2; p++) begin
      d.is_pair[p] = issue_if.is_pair[p];
      d.tail[p] = issue_if.tail[p];
      d.tail_link[p] = issue_if.tail_link[p];
      d.fp_tail[p] = issue_if.fp_tail[p];
      d.fp_tail_link[p] = issue_if.fp_tail_link[p];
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
    p.w_fp = 0;
    p.pct_fpair = 0;
    p.pct_r4 = 0;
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
    // FP traffic (scheduler chapter, "FP ports and FP pairs"; F and D integration chapter)
    phases.push_back(directed_phase("integer/FP chain", 7, chain_n, 1));
    phases.push_back(directed_phase("FMA chain", 8, chain_n, 1));
    phases.push_back(directed_phase("chain of FP pairs", 9, chain_n / 2, 1));
    phases.push_back(directed_phase("FP deadlock breaker, speculation on", 10, 6, 1));
    phases.push_back(directed_phase("FP deadlock breaker, speculation off", 10, 6, 0));
    phases.push_back(directed_phase("FP divides", 11, 12, 1));
    phases.push_back(directed_phase("FP load to use, speculation on", 12, 8, 1));
    phases.push_back(directed_phase("FP load to use, speculation off", 12, 8, 0));
    phases.push_back(directed_phase("P6 result slots", 13, 80, 1));
    p = base_phase("random FP mix", 7000);
    p.w_fp = 100;
    p.pct_fpair = 40;
    p.pct_r4 = 25;
    phases.push_back(p);
    p = base_phase("random FP, pairs and branches, many kills", 5000);
    p.w_fp = 150;
    p.pct_fpair = 60;
    p.pct_r4 = 30;
    p.w_br = 20;
    p.pct_mispredict = 30;
    phases.push_back(p);
    p = base_phase("random FP, loads with replays", 5000);
    p.w_fp = 100;
    p.pct_fpair = 40;
    p.pct_r4 = 25;
    p.w_load = 30;
    p.pct_ld_replay = 40;
    p.pct_io = 5;
    phases.push_back(p);
    p = base_phase("random FP, speculation off", 4000);
    p.w_fp = 100;
    p.pct_fpair = 40;
    p.pct_r4 = 25;
    p.load_spec_en = 1'b0;
    phases.push_back(p);
    p = base_phase("random FP, dispatch back-pressure and flushes", 4000);
    p.w_fp = 100;
    p.pct_fpair = 40;
    p.pct_r4 = 25;
    p.pct_disp = 30;
    p.flush_per_mille = 15;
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
    model = new(N, W, CFG.phys_regs, CFG.fp_phys_regs, MUL_LATENCY, FMA_LATENCY);
    env = new(cfg_name, W, N, CFG.phys_regs, CFG.fp_phys_regs, CFG.rob_entries,
              CFG.br_checkpoints, MUL_LATENCY, FMA_LATENCY, SEED);
    in = '{default: '0};
    rst_n <= 1'b0;
    drive(in);
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    foreach (phases[ph]) begin
      int unsigned cycles;
      int unsigned settle;
      int unsigned splits_before;
      int unsigned fp_splits_before;
      splits_before = model.n_split;
      fp_splits_before = model.n_fp_split;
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
              $write("%s c%0d DS slot %0d rob %0d pair %0b pend %0b port %0d ", cfg_name, env.cyc,
                     i, in.disp_entry[i].head.rob_idx, in.disp_entry[i].is_pair,
                     in.disp_entry[i].pending, in.disp_entry[i].port);
              for (int s = 0; s < 3; s++) begin
                $write("src %0s%0d/%0b/%0b ", in.disp_entry[i].src[s].fp ? "f" : "x",
                       in.disp_entry[i].src[s].tag, in.disp_entry[i].src[s].valid,
                       in.disp_entry[i].src[s].ready);
              end
              $display("dst %0s%0d", in.disp_entry[i].dst_fp ? "f" : "x", in.disp_entry[i].dst_tag);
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
          rst_n <= 1'b0;
          in = '{default: '0};
          drive(in);
          repeat (2) @(negedge clk);
          rst_n <= 1'b1;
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
        7: begin
          // Each link issues as soon as its producer's broadcast allows: 2 cycles after an
          // ALU, FMV or compare, FMA_LATENCY after an FMA
          if (env.chain_rf.size() != env.chain_gap.size()) begin
            $display("TEST FAILED: %s: integer/FP chain: %0d of %0d links issued", cfg_name,
                     env.chain_rf.size(), env.chain_gap.size());
            $fatal(1);
          end
          for (int k = 0; k + 1 < env.chain_rf.size(); k++) begin
            if (env.chain_rf[k+1] - env.chain_rf[k] != env.chain_gap[k]) begin
              $display("TEST FAILED: %s: integer/FP chain: link %0d issued %0d cycles after %0d",
                       cfg_name, k + 1, env.chain_rf[k+1] - env.chain_rf[k], k);
              $display("expected %0d", env.chain_gap[k]);
              $fatal(1);
            end
          end
          $display("%s: %s: %0d links, intervals as the broadcast table gives (2, 2, %0d, 2)",
                   cfg_name, phases[ph].name, env.chain_rf.size(), FMA_LATENCY);
          env.chain_gap.delete();
        end
        8: report_chain("dependent FMA chain", env.chain_rf, FMA_LATENCY, "instructions");
        9: report_chain("chain of FP pairs", env.chain_ex, FMA_LATENCY, "instructions");
        10: begin
          // The tail of every FP pair waits on an FP I/O load between head and tail
          if ((model.n_split - splits_before != phases[ph].insns) ||
              (model.n_fp_split - fp_splits_before != phases[ph].insns)) begin
            $display("TEST FAILED: %s: %0d splits (%0d FP) in \"%s\", expected %0d FP", cfg_name,
                     model.n_split - splits_before, model.n_fp_split - fp_splits_before,
                     phases[ph].name, phases[ph].insns);
            $fatal(1);
          end
          $display("%s: %s: %0d FP pairs split by the deadlock breaker", cfg_name,
                   phases[ph].name, phases[ph].insns);
        end
        12: begin
          foreach (env.ld_use_dist[i]) begin
            if (env.ld_use_dist[i] != (phases[ph].load_spec_en ? 3 : 5)) begin
              $display("TEST FAILED: %s: FP load-to-use RF distance %0d", cfg_name,
                       env.ld_use_dist[i]);
              $fatal(1);
            end
          end
          if (env.ld_use_dist.size() != phases[ph].insns) begin
            $display("TEST FAILED: %s: %0d FP load uses measured, expected %0d", cfg_name,
                     env.ld_use_dist.size(), phases[ph].insns);
            $fatal(1);
          end
          $display("%s: %s: %0d FP loads, FMA RF %0d cycles after the load's RF", cfg_name,
                   phases[ph].name, env.ld_use_dist.size(), phases[ph].load_spec_en ? 3 : 5);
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
    $display("%s: %0d pairs, %0d pending pairs, %0d releases dispatched", cfg_name,
             env.n_pairs_disp, env.n_pend_disp, env.n_rel_disp);
    $display("%s: model: %0d splits, %0d feedback reports, %0d pending completions, %0d releases",
             cfg_name, model.n_split, model.n_feedback, model.n_pend_cpl, model.n_pend_rel);
    $display("%s: model: %0d grants held for their set, %0d returned to waiting", cfg_name,
             model.n_issued_hold, model.n_replay_back);
    $display("%s: model: %0d grants cancelled, %0d tails removed by kills", cfg_name,
             model.n_cancel, model.n_tail_kill);
    $display("%s: FP: %0d executed on P6/P7: FMA %0d, FSGN %0d, FCMP %0d, FMV.X %0d", cfg_name,
             env.n_fp_exec, env.n_fp_kind[K_FMA], env.n_fp_kind[K_FSGN], env.n_fp_kind[K_FCMP],
             env.n_fp_kind[K_FMVXF]);
    $display("%s: FP: FCVT.X %0d, FCVT.F.F %0d, FMV.F %0d, FCVT.F.X %0d, FDIV/FSQRT %0d", cfg_name,
             env.n_fp_kind[K_FCVTXF], env.n_fp_kind[K_FCVTFF], env.n_fp_kind[K_FMVFX],
             env.n_fp_kind[K_FCVTFX], env.n_fp_kind[K_FDIV]);
    $display("%s: FP: %0d FP loads and %0d FP stores executed", cfg_name, env.n_fp_kind[K_FLOAD],
             env.n_fp_kind[K_FSTORE]);
    $display("%s: FP: %0d pairs dispatched whole, %0d as a pending head", cfg_name,
             env.n_fp_pairs_disp, env.n_fp_pend_disp);
    $display("%s: FP: %0d pairs executed as pairs, %0d R4 operations dispatched", cfg_name,
             env.n_fp_pair_exec, env.n_r4_disp);
    $display("%s: FP: %0d FP consumers of integer-to-FP moves and conversions", cfg_name,
             env.n_i2f);
    $display("%s: FP: %0d integer consumers of FP compares, moves and conversions", cfg_name,
             env.n_f2i);
    $display("%s: FP: %0d FP consumers of FP loads, %0d squashed by replays", cfg_name,
             env.n_fp_load_use, env.n_fp_squash);
    $display("%s: FP: %0d removed in RF, %0d cycles with fdiv_ready low", cfg_name, env.n_fp_kill,
             env.n_fdiv_busy);
    $display("%s: FP model: %0d FP pairs issued, %0d FP splits, %0d R4 issues", cfg_name,
             model.n_fp_pairs, model.n_fp_split, model.n_r4);
    $display("%s: FP model: %0d requests masked by a taken result slot, %0d FDIV held", cfg_name,
             model.n_res_block, model.n_fdiv_hold);
    $display("%s: FP model: %0d broadcasts met a waiting source of the other class", cfg_name,
             model.n_cross_class);
    $display("%s: FP model: %0d requests masked by a slot taken before a flush", cfg_name,
             model.n_res_block_flushed);
    $display("%s: FP model: %0d FP pairs issued alone, their tail removed by the grant's kill",
             cfg_name, model.n_fp_tail_kill_grant);
    // Every FP case of the plan must have been exercised
    begin
      string miss;
      miss = "";
      for (int k = int'(K_FMA); k <= int'(K_FSTORE); k++) begin
        tb_kind_e kk;
        kk = tb_kind_e'(k);
        if (env.n_fp_kind[k] == 0) miss = {miss, " ", kk.name()};
      end
      if (env.n_fp_pair_exec == 0) miss = {miss, " fp-pair"};
      if (model.n_fp_split == 0) miss = {miss, " fp-split"};
      if (model.n_r4 == 0) miss = {miss, " r4"};
      if (env.n_i2f == 0) miss = {miss, " int-to-fp-consumer"};
      if (env.n_f2i == 0) miss = {miss, " fp-to-int-consumer"};
      if (env.n_fp_load_use == 0) miss = {miss, " fp-load-use"};
      if (env.n_fp_squash == 0) miss = {miss, " fp-replay-squash"};
      if (env.n_fp_kill == 0) miss = {miss, " fp-kill-in-rf"};
      if (model.n_res_block == 0) miss = {miss, " result-slot-block"};
      if (model.n_fdiv_hold == 0) miss = {miss, " fdiv-hold"};
      if (model.n_cross_class == 0) miss = {miss, " cross-class-tag"};
      if (miss != "") begin
        $display("TEST FAILED: %s: FP cases not exercised:%s", cfg_name, miss);
        $fatal(1);
      end
    end
    done = 1'b1;
  end

endmodule
