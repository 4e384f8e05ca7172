// wh_fpu_fma: one FMA pipe: fused multiply-add, ADD, SUB and MUL in binary32 and binary64.
//
// Function: stage 1 decodes the operands, fixes special results and forms the radix-4
//   Booth rows with the first compressor level; stage 2 computes the alignment from the
//   exponents, finishes the product's carry-save tree and adds the aligned addend; stage 3
//   adds the two rows and finds the leading one; stage 4 normalizes, rounds (all five
//   modes, subnormals, flags with tininess after rounding) and selects the result into
//   res_o. The waiting station holds pair tails and sends each into stage 1 with its
//   head's result from res_o (FPU chapter, section "FMA pipe").
// Latency: FMA_LATENCY (4): req_i in cycle t, res_o in t + 4. A tail issued with its head
//   in t enters stage 1 in t + 4 and is on res_o in t + 8.
// Handshakes: none; one operation a cycle. The issuer keeps req_i.valid clear in the cycle a
//   tail enters (its head's issue + FMA_LATENCY); tail_i is valid only with req_i.valid.
//   An operation whose mask bit is killed, or any on a flush, is dropped in the stage or
//   station slot it is in; cleared_i bits are removed everywhere each cycle, and res_o
//   carries the mask as updated up to its register.
module wh_fpu_fma (
  // Clock and synchronous reset
  input  logic                      clk,
  input  logic                      rst_n,
  // Kill, flush and mask bits cleared in this cycle
  input  wh_execute_pkg::exe_kill_t kill_i,
  input  wh_core_pkg::br_mask_t     cleared_i,
  // Operation, and the tail of a pair issued with it
  input  wh_fpu_pkg::fma_req_t      req_i,
  input  wh_fpu_pkg::fma_tail_t     tail_i,
  // Result register, and a tail waiting in the station
  output wh_fpu_pkg::fp_res_t       res_o,
  output logic                      ws_busy_o
);

  import wh_fpu_pkg::*;

  if (FMA_LATENCY != 4) begin : g_check_latency
    $fatal(1, "wh_fpu_fma: the pipe has four stages, FMA_LATENCY must be 4");
  end

  localparam int unsigned S1_ROWS = fma_tree_rows(FMA_TREE_ROWS, FMA_TREE_S1_LEVELS);

  // -------------------------------------------------------------------------
  // Stage 1: the issued operation or a tail from the waiting station
  // -------------------------------------------------------------------------
  fma_req_t tail_req;
  logic tail_due;
  fma_req_t s1;

  wh_fpu_fma_ws u_ws (
      .clk         (clk),
      .rst_n       (rst_n),
      .kill_i      (kill_i),
      .cleared_i   (cleared_i),
      .head_valid_i(req_i.valid),
      .tail_i      (tail_i),
      .fwd_data_i  (res_o.data),
      .tail_o      (tail_req),
      .tail_due_o  (tail_due),
      .busy_o      (ws_busy_o)
  );

  // The select does not wait for the kill (the tail's valid does), so that kill_i reaches
  // only the valid bits of stage 1
  assign s1 = tail_due ? tail_req : req_i;

  fma_sig_t s1_x_sig;
  fma_sig_t s1_y_sig;
  fma_sig_t s1_z_sig;
  fma_exp_t s1_x_exp;
  fma_exp_t s1_y_exp;
  fma_exp_t s1_z_exp;
  logic s1_prod_zero;
  logic s1_add_zero;
  logic s1_sub;
  fma_rnd_ctl_t s1_ctl;
  fma_win_t s1_rows[S1_ROWS];

  wh_fpu_fma_prep u_prep (
      .op_i      (s1.op),
      .fmt_i     (s1.fmt),
      .rm_i      (s1.rm),
      .a_i       (s1.a),
      .b_i       (s1.b),
      .c_i       (s1.c),
      .x_sig_o   (s1_x_sig),
      .y_sig_o   (s1_y_sig),
      .z_sig_o   (s1_z_sig),
      .x_exp_o    (s1_x_exp),
      .y_exp_o    (s1_y_exp),
      .z_exp_o    (s1_z_exp),
      .prod_zero_o(s1_prod_zero),
      .add_zero_o (s1_add_zero),
      .sub_o      (s1_sub),
      .ctl_o      (s1_ctl)
  );

  wh_fpu_fma_booth u_booth (
      .x_i   (s1_x_sig),
      .y_i   (s1_y_sig),
      .rows_o(s1_rows)
  );

  // -------------------------------------------------------------------------
  // Stage 2: product tree, addend alignment
  // -------------------------------------------------------------------------
  logic s2_valid_q;
  fp_tag_t s2_tag_q;
  fma_rnd_ctl_t s2_ctl_q;
  fma_win_t s2_rows_q[S1_ROWS];
  fma_sig_t s2_z_sig_q;
  fma_exp_t s2_x_exp_q;
  fma_exp_t s2_y_exp_q;
  fma_exp_t s2_z_exp_q;
  logic s2_prod_zero_q;
  logic s2_add_zero_q;
  logic s2_sub_q;

  wh_fpu_misc_stage u_s2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .kill_i   (kill_i),
      .cleared_i(cleared_i),
      .valid_i  (s1.valid),
      .tag_i    (s1.tag),
      .valid_o  (s2_valid_q),
      .tag_o    (s2_tag_q)
  );

  always_ff @(posedge clk) begin
    if (s1.valid) begin
      s2_ctl_q <= s1_ctl;
      s2_rows_q <= s1_rows;
      s2_z_sig_q <= s1_z_sig;
      s2_x_exp_q <= s1_x_exp;
      s2_y_exp_q <= s1_y_exp;
      s2_z_exp_q <= s1_z_exp;
      s2_prod_zero_q <= s1_prod_zero;
      s2_add_zero_q <= s1_add_zero;
      s2_sub_q <= s1_sub;
    end
  end

  fma_pos_t s2_shift;
  logic s2_proxy;
  fma_exp_t s2_exp_base;
  fma_win_t s2_sum;
  fma_win_t s2_carry;
  logic s2_sticky;
  logic s2_emin_in;
  logic s2_emin_above;
  fma_pos_t s2_emin_pos;

  wh_fpu_fma_expo u_expo (
      .x_exp_i     (s2_x_exp_q),
      .y_exp_i     (s2_y_exp_q),
      .z_exp_i     (s2_z_exp_q),
      .prod_zero_i (s2_prod_zero_q),
      .add_zero_i  (s2_add_zero_q),
      .fmt_i       (s2_ctl_q.fmt),
      .shift_o     (s2_shift),
      .proxy_o     (s2_proxy),
      .exp_base_o  (s2_exp_base),
      .emin_in_o   (s2_emin_in),
      .emin_above_o(s2_emin_above),
      .emin_pos_o  (s2_emin_pos)
  );

  wh_fpu_fma_tree #(
      .NIN(S1_ROWS)
  ) u_tree (
      .rows_i  (s2_rows_q),
      .z_sig_i (s2_z_sig_q),
      .shift_i (s2_shift),
      .sub_i   (s2_sub_q),
      .proxy_i (s2_proxy),
      .sum_o   (s2_sum),
      .carry_o (s2_carry),
      .sticky_o(s2_sticky)
  );

  // -------------------------------------------------------------------------
  // Stage 3: addition and leading one
  // -------------------------------------------------------------------------
  logic s3_valid_q;
  fp_tag_t s3_tag_q;
  fma_rnd_ctl_t s3_ctl_q;
  fma_win_t s3_sum_q;
  fma_win_t s3_carry_q;
  fma_exp_t s3_exp_base_q;
  logic s3_cin_q;
  logic s3_sticky_q;
  logic s3_emin_in_q;
  logic s3_emin_above_q;
  fma_pos_t s3_emin_pos_q;

  wh_fpu_misc_stage u_s3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .kill_i   (kill_i),
      .cleared_i(cleared_i),
      .valid_i  (s2_valid_q),
      .tag_i    (s2_tag_q),
      .valid_o  (s3_valid_q),
      .tag_o    (s3_tag_q)
  );

  // The subtraction's carry-in is dropped when addend bits were shifted out: the sum is
  // then the difference truncated to the window, and the sticky bit holds the rest
  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_ctl_q <= s2_ctl_q;
      s3_sum_q <= s2_sum;
      s3_carry_q <= s2_carry;
      s3_exp_base_q <= s2_exp_base;
      s3_cin_q <= s2_sub_q && !s2_sticky;
      s3_sticky_q <= s2_sticky;
      s3_emin_in_q <= s2_emin_in;
      s3_emin_above_q <= s2_emin_above;
      s3_emin_pos_q <= s2_emin_pos;
    end
  end

  fma_win_t s3_mag;
  logic s3_neg;
  logic s3_zero;
  fma_pos_t s3_pos;

  wh_fpu_fma_add u_add (
      .sum_i       (s3_sum_q),
      .carry_i     (s3_carry_q),
      .cin_i       (s3_cin_q),
      .emin_in_i   (s3_emin_in_q),
      .emin_above_i(s3_emin_above_q),
      .emin_pos_i  (s3_emin_pos_q),
      .mag_o       (s3_mag),
      .neg_o       (s3_neg),
      .zero_o      (s3_zero),
      .pos_o       (s3_pos)
  );

  // -------------------------------------------------------------------------
  // Stage 4: normalization, rounding, result selection
  // -------------------------------------------------------------------------
  logic s4_valid_q;
  fp_tag_t s4_tag_q;
  fma_rnd_ctl_t s4_ctl_q;
  fma_win_t s4_mag_q;
  fma_pos_t s4_pos_q;
  fma_exp_t s4_exp_base_q;
  logic s4_sticky_q;
  logic s4_zero_q;

  wh_fpu_misc_stage u_s4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .kill_i   (kill_i),
      .cleared_i(cleared_i),
      .valid_i  (s3_valid_q),
      .tag_i    (s3_tag_q),
      .valid_o  (s4_valid_q),
      .tag_o    (s4_tag_q)
  );

  // A negative difference means the addend was larger: the result takes its sign
  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_ctl_q <= s3_ctl_q;
      s4_ctl_q.sign <= s3_ctl_q.sign ^ s3_neg;
      s4_mag_q <= s3_mag;
      s4_pos_q <= s3_pos;
      s4_exp_base_q <= s3_exp_base_q;
      s4_sticky_q <= s3_sticky_q;
      s4_zero_q <= s3_zero;
    end
  end

  fp_reg_t s4_data;
  fp_flags_t s4_flags;

  wh_fpu_fma_round u_round (
      .mag_i   (s4_mag_q),
      .pos_i   (s4_pos_q),
      .exp_base_i(s4_exp_base_q),
      .sticky_i(s4_sticky_q),
      .zero_i  (s4_zero_q),
      .ctl_i   (s4_ctl_q),
      .data_o  (s4_data),
      .flags_o (s4_flags)
  );

  // -------------------------------------------------------------------------
  // Result register
  // -------------------------------------------------------------------------
  logic res_valid_q;
  fp_tag_t res_tag_q;
  fp_reg_t res_data_q;
  fp_flags_t res_flags_q;

  wh_fpu_misc_stage u_res (
      .clk      (clk),
      .rst_n    (rst_n),
      .kill_i   (kill_i),
      .cleared_i(cleared_i),
      .valid_i  (s4_valid_q),
      .tag_i    (s4_tag_q),
      .valid_o  (res_valid_q),
      .tag_o    (res_tag_q)
  );

  always_ff @(posedge clk) begin
    if (s4_valid_q) begin
      res_data_q <= s4_data;
      res_flags_q <= s4_flags;
    end
  end

  always_comb begin : p_res
    res_o.valid = res_valid_q;
    res_o.to_int = 1'b0;
    res_o.data = res_data_q;
    res_o.flags = res_flags_q;
    res_o.tag = res_tag_q;
  end

endmodule
