// Unit test of the execute functional units against reference computations
// (tb_execute_ref_pkg, written from the ISA manual and the execute chapter):
// (1) wh_execute_alu on random and corner operands for every operation and W form;
// (2) wh_execute_brcheck: direction, target, misprediction, CFI type and link for every
//     branch kind with correct and wrong predictions;
// (3) wh_execute_mul: a multiply a cycle with random operations, corner operands, kills by
//     branch mask, flushes and mask clears; every result must leave M3 two cycles after M1;
// (4) wh_execute_div: divides with corner operands (division by zero, overflow, W forms),
//     random port availability, kills and flushes; every result and its cycle (FIN in
//     e + 2 + m for m radix-4 steps, taken in the first cycle with the port free) are
//     checked; then the latency against the operand width is measured and printed.
module tb_execute_fu;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_execute_pkg::*;
  import tb_execute_ref_pkg::*;

  localparam int unsigned ALU_VECTORS = 200000;
  localparam int unsigned BR_VECTORS = 100000;
  localparam int unsigned MUL_CYCLES = 60000;
  localparam int unsigned DIV_OPS = 6000;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR (cycle %0d): %s", cycle, msg);
  endtask

  // ---------------------------------------------------------------------------
  // ALU
  // ---------------------------------------------------------------------------
  alu_op_e alu_op;
  logic alu_op32;
  xlen_t alu_a;
  xlen_t alu_b;
  xlen_t alu_result;

  wh_execute_alu u_alu (
      .op    (alu_op),
      .op32  (alu_op32),
      .a     (alu_a),
      .b     (alu_b),
      .result(alu_result)
  );

  localparam alu_op_e ALU_OPS[10] = '{
      ALU_ADD,
      ALU_SUB,
      ALU_SLL,
      ALU_SLT,
      ALU_SLTU,
      ALU_XOR,
      ALU_SRL,
      ALU_SRA,
      ALU_OR,
      ALU_AND
  };
  localparam alu_op_e ALU_W_OPS[5] = '{ALU_ADD, ALU_SUB, ALU_SLL, ALU_SRL, ALU_SRA};

  task automatic alu_check(alu_op_e op, logic op32, xlen_t a, xlen_t b);
    xlen_t expected;
    alu_op = op;
    alu_op32 = op32;
    alu_a = a;
    alu_b = b;
    #1;
    expected = ref_alu(op, op32, a, b);
    if (alu_result !== expected) begin
      fail($sformatf(
           "ALU %s op32=%0d a=%h b=%h: got %h expected %h",
           op.name(),
           op32,
           a,
           b,
           alu_result,
           expected
           ));
    end
  endtask

  task automatic run_alu();
    xlen_t corners[10] = '{
        64'd0,
        '1,
        64'h8000_0000_0000_0000,
        64'h7FFF_FFFF_FFFF_FFFF,
        64'h0000_0000_8000_0000,
        64'hFFFF_FFFF_8000_0000,
        64'h0000_0000_7FFF_FFFF,
        64'd31,
        64'd32,
        64'd63
    };
    foreach (corners[i]) begin
      foreach (corners[j]) begin
        foreach (ALU_OPS[k]) alu_check(ALU_OPS[k], 1'b0, corners[i], corners[j]);
        foreach (ALU_W_OPS[k]) alu_check(ALU_W_OPS[k], 1'b1, corners[i], corners[j]);
      end
    end
    for (int unsigned n = 0; n < ALU_VECTORS; n++) begin
      logic w;
      xlen_t a;
      xlen_t b;
      w = ($urandom_range(0, 3) == 0);
      a = rand_operand();
      b = ($urandom_range(0, 3) == 0) ? 64'($urandom_range(0, 63)) : rand_operand();
      if (w) alu_check(ALU_W_OPS[$urandom_range(0, 4)], 1'b1, a, b);
      else alu_check(ALU_OPS[$urandom_range(0, 9)], 1'b0, a, b);
    end
    $display("ALU: %0d corner and %0d random vectors checked", 10 * 10 * 15, ALU_VECTORS);
  endtask

  // ---------------------------------------------------------------------------
  // Branch evaluation
  // ---------------------------------------------------------------------------
  br_op_e br_op;
  logic br_rvc;
  areg_t br_rd;
  areg_t br_rs1;
  logic br_pred_taken;
  xlen_t br_a;
  xlen_t br_b;
  vaddr_t br_pc;
  logic [31:0] br_imm;
  vaddr_t br_pred_next;
  logic br_taken;
  vaddr_t br_target;
  logic br_mispredict;
  cfi_type_e br_cfi;
  xlen_t br_link;

  wh_execute_brcheck u_brcheck (
      .op        (br_op),
      .is_rvc    (br_rvc),
      .rd        (br_rd),
      .rs1       (br_rs1),
      .pred_taken(br_pred_taken),
      .a         (br_a),
      .b         (br_b),
      .pc        (br_pc),
      .imm       (sext32(br_imm)),
      .pred_next (br_pred_next),
      .taken     (br_taken),
      .target    (br_target),
      .mispredict(br_mispredict),
      .cfi_type  (br_cfi),
      .link      (br_link)
  );

  task automatic run_branch();
    int unsigned counts[4];
    counts = '{default: 0};
    for (int unsigned n = 0; n < BR_VECTORS; n++) begin
      ref_branch_t r;
      vaddr_t true_target;
      br_op = br_op_e'($urandom_range(0, 7));
      br_rvc = 1'($urandom_range(0, 1));
      br_rd = ($urandom_range(0, 2) == 0) ? areg_t'(($urandom_range(0, 1) == 1) ? 1 : 5) :
          areg_t'($urandom_range(0, 31));
      br_rs1 = ($urandom_range(0, 2) == 0) ? areg_t'(($urandom_range(0, 1) == 1) ? 1 : 5) :
          areg_t'($urandom_range(0, 31));
      br_a = rand_operand();
      br_b = ($urandom_range(0, 3) == 0) ? br_a : rand_operand();
      br_pc = {$urandom(), $urandom()} & ~64'd1;
      if ($urandom_range(0, 7) == 0)
        br_pc = 64'hFFFF_FFFF_FFFF_FFF0 + 64'($urandom_range(0, 7) * 2);
      case (br_op)
        BR_JAL: br_imm = 32'($signed({20'($urandom()), 1'b0}));
        BR_JALR: br_imm = 32'($signed(12'($urandom_range(0, 4095))));
        default: br_imm = 32'($signed({12'($urandom_range(0, 4095)), 1'b0}));
      endcase
      // Branch and JAL offsets are even by encoding; a JALR offset may be odd.
      if ($urandom_range(0, 9) == 0) br_imm = $urandom() & ((br_op == BR_JALR) ? '1 : ~32'd1);
      true_target = (br_op == BR_JALR) ? ((br_a + sext32(br_imm)) & ~64'd1) :
          (br_pc + sext32(br_imm));
      br_pred_taken = 1'($urandom_range(0, 1));
      case ($urandom_range(
          0, 3
      ))
        0: br_pred_next = true_target;
        1: br_pred_next = true_target ^ (64'd1 << $urandom_range(1, 63));
        2: br_pred_next = true_target | 64'd1;  // bit 0 is not compared
        default: br_pred_next = {$urandom(), $urandom()};
      endcase
      #1;
      r = ref_branch(br_op, br_a, br_b, br_pc, br_imm, br_pred_taken, br_pred_next, br_rvc, br_rd,
                     br_rs1);
      if (br_taken !== r.taken || br_target !== r.target || br_mispredict !== r.mispredict ||
          br_cfi !== r.cfi || br_link !== r.link) begin
        fail($sformatf(
             {
               "BR %s a=%h b=%h pc=%h imm=%h pred=%0d next=%h: got t%0d %h m%0d %s",
               " %h, expected t%0d %h m%0d %s %h"
             },
             br_op.name(),
             br_a,
             br_b,
             br_pc,
             br_imm,
             br_pred_taken,
             br_pred_next,
             br_taken,
             br_target,
             br_mispredict,
             br_cfi.name(),
             br_link,
             r.taken,
             r.target,
             r.mispredict,
             r.cfi.name(),
             r.link
             ));
      end
      counts[{r.taken, r.mispredict}]++;
    end
    $display("BR: %0d vectors (not taken/ok %0d, not taken/mispredict %0d, taken/ok %0d, %s %0d)",
             BR_VECTORS, counts[0], counts[1], counts[2], "taken/mispredict", counts[3]);
    if (counts[0] == 0 || counts[1] == 0 || counts[2] == 0 || counts[3] == 0) begin
      fail("branch outcome class not covered");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Kill, flush and mask clears shared by the multiplier and the divider benches
  // ---------------------------------------------------------------------------
  exe_kill_t kill;
  br_mask_t cleared;

  task automatic random_kill(int unsigned kill_pct, int unsigned flush_pct);
    kill.kill_valid = ($urandom_range(0, 99) < kill_pct);
    kill.kill_tag = br_tag_t'($urandom_range(0, 15));
    kill.flush = ($urandom_range(0, 999) < flush_pct);
    cleared = ($urandom_range(0, 3) == 0) ? (br_mask_t'(1) << $urandom_range(0, 15)) : '0;
  endtask

  function automatic logic model_killed(br_mask_t mask);
    return kill.flush || (kill.kill_valid && mask[kill.kill_tag]);
  endfunction

  // ---------------------------------------------------------------------------
  // Multiplier
  // ---------------------------------------------------------------------------
  logic mul_in_valid;
  mdu_op_e mul_in_op;
  logic mul_in_op32;
  xlen_t mul_in_a;
  xlen_t mul_in_b;
  preg_t mul_in_pdst;
  logic mul_in_pdst_valid;
  rob_idx_t mul_in_rob_idx;
  br_mask_t mul_in_mask;
  logic mul_res_valid;
  logic mul_m3_busy;
  xlen_t mul_res_data;
  preg_t mul_res_pdst;
  logic mul_res_pdst_valid;
  rob_idx_t mul_res_rob_idx;
  br_mask_t mul_res_mask;

  wh_execute_mul u_mul (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (mul_in_valid),
      .in_op         (mul_in_op),
      .in_op32       (mul_in_op32),
      .in_a          (mul_in_a),
      .in_b          (mul_in_b),
      .in_pdst       (mul_in_pdst),
      .in_pdst_valid (mul_in_pdst_valid),
      .in_rob_idx    (mul_in_rob_idx),
      .in_mask       (mul_in_mask),
      .kill          (kill),
      .cleared       (cleared),
      .res_valid     (mul_res_valid),
      .m3_busy       (mul_m3_busy),
      .res_data      (mul_res_data),
      .res_pdst      (mul_res_pdst),
      .res_pdst_valid(mul_res_pdst_valid),
      .res_rob_idx   (mul_res_rob_idx),
      .res_mask      (mul_res_mask)
  );

  typedef struct {
    logic valid;
    xlen_t data;
    preg_t pdst;
    logic pdst_valid;
    rob_idx_t rob_idx;
    br_mask_t mask;
  } mul_exp_t;

  task automatic run_mul();
    mul_exp_t stage[3];  // operations in M1, M2, M3 at the start of the cycle
    int unsigned checked;
    int unsigned killed;
    checked = 0;
    killed = 0;
    foreach (stage[s]) stage[s].valid = 1'b0;
    for (int unsigned n = 0; n < MUL_CYCLES; n++) begin
      @(negedge clk);
      random_kill(4, 2);
      mul_in_valid = ($urandom_range(0, 7) != 0);
      mul_in_op = mdu_op_e'($urandom_range(0, 3));
      mul_in_op32 = (mul_in_op == MDU_MUL) && ($urandom_range(0, 2) == 0);
      mul_in_a = rand_operand();
      mul_in_b = rand_operand();
      mul_in_pdst = preg_t'($urandom());
      mul_in_pdst_valid = $urandom_range(0, 7) != 0;
      mul_in_rob_idx = rob_idx_t'($urandom());
      mul_in_mask = br_mask_t'($urandom()) & br_mask_t'($urandom());
      stage[0].valid = mul_in_valid;
      stage[0].data = ref_mul(mul_in_op, mul_in_op32, mul_in_a, mul_in_b);
      stage[0].pdst = mul_in_pdst;
      stage[0].pdst_valid = mul_in_pdst_valid;
      stage[0].rob_idx = mul_in_rob_idx;
      stage[0].mask = mul_in_mask;
      #1;
      // M3 output of this cycle; m3_busy also counts an operation killed in this cycle
      if (mul_m3_busy !== stage[2].valid) begin
        fail($sformatf("MUL m3_busy %0d expected %0d", mul_m3_busy, stage[2].valid));
      end
      if (stage[2].valid && model_killed(stage[2].mask)) begin
        stage[2].valid = 1'b0;
        killed++;
      end
      if (mul_res_valid !== stage[2].valid) begin
        fail($sformatf("MUL res_valid %0d expected %0d", mul_res_valid, stage[2].valid));
      end else if (stage[2].valid) begin
        checked++;
        if (mul_res_data !== stage[2].data || mul_res_pdst !== stage[2].pdst ||
            mul_res_pdst_valid !== stage[2].pdst_valid || mul_res_rob_idx !== stage[2].rob_idx ||
            mul_res_mask !== (stage[2].mask & ~cleared)) begin
          fail($sformatf(
               "MUL result %h pdst %0d rob %0d mask %h, expected %h %0d %0d %h",
               mul_res_data,
               mul_res_pdst,
               mul_res_rob_idx,
               mul_res_mask,
               stage[2].data,
               stage[2].pdst,
               stage[2].rob_idx,
               stage[2].mask & ~cleared
               ));
        end
      end
      // Advance the model: kills of this cycle, then mask clears
      for (int s = 1; s >= 0; s--) begin
        if (stage[s].valid && model_killed(stage[s].mask)) begin
          stage[s].valid = 1'b0;
          killed++;
        end
        stage[s+1] = stage[s];
        stage[s+1].mask = stage[s].mask & ~cleared;
      end
    end
    @(negedge clk);
    mul_in_valid = 1'b0;
    kill = '0;
    cleared = '0;
    $display("MUL: %0d results checked, %0d operations killed", checked, killed);
    if (checked < MUL_CYCLES / 2 || killed == 0) fail("multiplier traffic too small");
  endtask

  // ---------------------------------------------------------------------------
  // Divider
  // ---------------------------------------------------------------------------
  logic div_start;
  mdu_op_e div_op;
  logic div_op32;
  xlen_t div_a;
  xlen_t div_b;
  preg_t div_pdst;
  logic div_pdst_valid;
  rob_idx_t div_rob_idx;
  br_mask_t div_mask;
  logic div_idle;
  logic div_port_free;
  logic div_res_valid;
  xlen_t div_res_data;
  preg_t div_res_pdst;
  logic div_res_pdst_valid;
  rob_idx_t div_res_rob_idx;
  br_mask_t div_res_mask;

  wh_execute_div u_div (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (div_start),
      .start_op        (div_op),
      .start_op32      (div_op32),
      .start_a         (div_a),
      .start_b         (div_b),
      .start_pdst      (div_pdst),
      .start_pdst_valid(div_pdst_valid),
      .start_rob_idx   (div_rob_idx),
      .start_mask      (div_mask),
      .idle            (div_idle),
      .kill            (kill),
      .cleared         (cleared),
      .port_free       (div_port_free),
      .res_valid       (div_res_valid),
      .res_data        (div_res_data),
      .res_pdst        (div_res_pdst),
      .res_pdst_valid  (div_res_pdst_valid),
      .res_rob_idx     (div_res_rob_idx),
      .res_mask        (div_res_mask)
  );

  task automatic run_div();
    int unsigned done_count;
    int unsigned killed_count;
    int unsigned max_latency;
    int unsigned iter_hist[3];
    done_count = 0;
    killed_count = 0;
    max_latency = 0;
    iter_hist = '{default: 0};
    for (int unsigned n = 0; n < DIV_OPS; n++) begin
      xlen_t expected;
      int unsigned iters;
      int unsigned fin_at;
      int unsigned t;
      br_mask_t mask;
      logic port_busy_mode;
      logic kill_mode;
      logic done;
      // start cycle e
      @(negedge clk);
      kill = '0;
      cleared = '0;
      div_port_free = 1'b1;
      if (!div_idle) fail("divider not idle before a start");
      div_op = mdu_op_e'($urandom_range(4, 7));
      div_op32 = ($urandom_range(0, 2) == 0);
      div_a = rand_operand();
      div_b = ($urandom_range(0, 9) == 0) ? 64'd0 : rand_operand();
      if ($urandom_range(0, 15) == 0) begin
        div_a = div_op32 ? 64'h0000_0000_8000_0000 : 64'h8000_0000_0000_0000;
        div_b = '1;
      end
      div_pdst = preg_t'($urandom());
      div_pdst_valid = $urandom_range(0, 7) != 0;
      div_rob_idx = rob_idx_t'($urandom());
      div_mask = br_mask_t'($urandom()) & br_mask_t'($urandom()) & br_mask_t'($urandom());
      div_start = 1'b1;
      expected = ref_div(div_op, div_op32, div_a, div_b);
      iters = ref_div_iterations(div_op, div_op32, div_a, div_b);
      iter_hist[(iters==0)?0 : ((iters<17)?1 : 2)]++;
      mask = div_mask;
      port_busy_mode = ($urandom_range(0, 3) == 0);
      kill_mode = ($urandom_range(0, 7) == 0);
      // FIN is first reached in e + 2 + iters; t counts cycles after e
      fin_at = 2 + iters;
      done = 1'b0;
      t = 0;
      while (!done) begin
        @(negedge clk);
        t++;
        div_start = 1'b0;
        div_port_free = port_busy_mode ? ($urandom_range(0, 2) == 0) : 1'b1;
        if (kill_mode) random_kill(5, 5);
        else begin
          kill = '0;
          cleared = ($urandom_range(0, 3) == 0) ? (br_mask_t'(1) << $urandom_range(0, 15)) : '0;
        end
        #1;
        if (model_killed(mask)) begin
          if (div_res_valid) fail("DIV result of a killed divide");
          killed_count++;
          done = 1'b1;
        end else if (t >= fin_at && div_port_free) begin
          if (!div_res_valid) begin
            fail($sformatf(
                 "DIV %s op32=%0d a=%h b=%h: no result in cycle e+%0d (FIN e+%0d)",
                 div_op.name(),
                 div_op32,
                 div_a,
                 div_b,
                 t,
                 fin_at
                 ));
          end else if (div_res_data !== expected || div_res_pdst !== div_pdst ||
                       div_res_pdst_valid !== div_pdst_valid || div_res_rob_idx !== div_rob_idx ||
                       div_res_mask !== (mask & ~cleared)) begin
            fail($sformatf(
                 "DIV %s op32=%0d a=%h b=%h: got %h expected %h",
                 div_op.name(),
                 div_op32,
                 div_a,
                 div_b,
                 div_res_data,
                 expected
                 ));
          end
          done_count++;
          if (t > max_latency) max_latency = t;
          done = 1'b1;
        end else if (div_res_valid) begin
          fail($sformatf(
               "DIV result early in cycle e+%0d (FIN e+%0d, port %0d)", t, fin_at, div_port_free));
          done = 1'b1;
        end
        mask = mask & ~cleared;
        if (t > 200) begin
          fail("DIV did not finish");
          done = 1'b1;
        end
      end
      @(negedge clk);
      kill = '0;
      cleared = '0;
      #1;
      if (!div_idle) fail("divider not idle after its result or abort");
    end
    $display("DIV: %0d results, %0d aborted; steps 0: %0d, 1-16: %0d, 17-32: %0d; %s %0d",
             done_count, killed_count, iter_hist[0], iter_hist[1], iter_hist[2],
             "longest result cycle after accept", max_latency);
    if (killed_count == 0 || iter_hist[0] == 0 || iter_hist[2] == 0) begin
      fail("divider cases not covered");
    end
  endtask

  // Latency against operand width: DIVU of a dividend of w significant bits by a divisor of
  // one significant bit (the longest quotient for that width) and of w/2 bits, from the
  // accept cycle e to the FIN cycle with the port free (the result is in R_MDU one cycle
  // later). Each figure is checked against the execute chapter's step count.
  task automatic div_latency_one(xlen_t a, xlen_t b, logic op32, output int unsigned t);
    @(negedge clk);
    kill = '0;
    cleared = '0;
    div_port_free = 1'b1;
    div_op = MDU_DIVU;
    div_op32 = op32;
    div_a = a;
    div_b = b;
    div_pdst = '0;
    div_pdst_valid = 1'b1;
    div_rob_idx = '0;
    div_mask = '0;
    div_start = 1'b1;
    t = 0;
    do begin
      @(negedge clk);
      div_start = 1'b0;
      t++;
      #1;
    end while (!div_res_valid && t < 200);
    if (div_res_data !== ref_div(MDU_DIVU, op32, a, b)) begin
      fail($sformatf("DIV latency sweep: DIVU %h / %h wrong result", a, b));
    end
    if (t != 2 + ref_div_iterations(MDU_DIVU, op32, a, b)) begin
      fail($sformatf(
           "DIV latency sweep: DIVU %h / %h FIN in e+%0d, expected e+%0d",
           a,
           b,
           t,
           2 + ref_div_iterations(
               MDU_DIVU, op32, a, b
           )
           ));
    end
    @(negedge clk);
  endtask

  task automatic run_div_latency();
    localparam int unsigned WIDTHS[10] = '{1, 2, 8, 16, 24, 32, 40, 48, 56, 64};
    string line;
    int unsigned t_long;
    int unsigned t_half;
    int unsigned t_w;
    line = "";
    foreach (WIDTHS[i]) begin
      xlen_t a;
      xlen_t b_half;
      a = (WIDTHS[i] == 64) ? '1 : ((xlen_t'(1) << WIDTHS[i]) - 1);
      b_half = (xlen_t'(1) << (WIDTHS[i] / 2)) | 64'd1;
      div_latency_one(a, 64'd1, 1'b0, t_long);
      div_latency_one(a, b_half, 1'b0, t_half);
      line = {line, $sformatf(" %0d:%0d/%0d", WIDTHS[i], t_long + 1, t_half + 1)};
    end
    div_latency_one(64'h0000_0000_ffff_ffff, 64'd1, 1'b1, t_w);
    $display("DIV latency, accept to result in R_MDU (cycles), dividend bits: %s %s%s", line,
             "(divisor of 1 bit / of half the bits); DIVUW of 32 bits by 1:", $sformatf(" %0d",
                                                                                        t_w + 1));
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    kill = '0;
    cleared = '0;
    mul_in_valid = 1'b0;
    div_start = 1'b0;
    div_port_free = 1'b1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    run_alu();
    run_branch();
    run_mul();
    run_div();
    run_div_latency();
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
