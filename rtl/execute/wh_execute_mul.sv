// wh_execute_mul: pipelined 64 x 64 multiplier, one MUL/MULH/MULHSU/MULHU/MULW a cycle.
//
// Function: the 128-bit product A*B - sa*(B << 64) - sb*(A << 64) (mod 2**128) of the unsigned
//   operand values A, B, where sa (sb) is set for a signed negative rs1 (rs2): MULH both
//   signed, MULHSU rs1 signed. M1 (the EX cycle) forms the sixteen 16 x 16 partial products
//   and the correction terms; M2 reduces seven product rows, two correction rows and one
//   constant row with 3:2 compressors to a sum and a carry; M3 adds them (64-bit adders with a
//   carry select for the upper half) and selects the result: MUL low 64 bits, MULW the
//   sign-extended low 32, MULH* the upper 64. Kill and flush remove an operation in any stage;
//   cleared mask bits are removed every cycle.
// Latency: operands in M1 (cycle e) -> result out of M3 in e+2 (res_o), in R_MDU in e+3.
// Handshakes: none; one new operation a cycle.
module wh_execute_mul (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Operation in M1 (EX)
  input logic in_valid,
  input wh_core_pkg::mdu_op_e in_op,
  input logic in_op32,
  input wh_isa_pkg::xlen_t in_a,
  input wh_isa_pkg::xlen_t in_b,
  input wh_core_pkg::preg_t in_pdst,
  input logic in_pdst_valid,
  input wh_core_pkg::rob_idx_t in_rob_idx,
  input wh_core_pkg::br_mask_t in_mask,
  // Kill, flush and mask bits cleared in this cycle
  input wh_execute_pkg::exe_kill_t kill,
  input wh_core_pkg::br_mask_t cleared,
  // Result out of M3 (enters R_MDU at the end of the cycle)
  output logic res_valid,
  output logic m3_busy,
  output wh_isa_pkg::xlen_t res_data,
  output wh_core_pkg::preg_t res_pdst,
  output logic res_pdst_valid,
  output wh_core_pkg::rob_idx_t res_rob_idx,
  output wh_core_pkg::br_mask_t res_mask
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_execute_pkg::*;

  localparam int unsigned PROD_ROWS = 10;

  typedef struct packed {
    logic hi;       // MULH, MULHSU, MULHU: upper 64 bits
    logic op32;     // MULW
    preg_t pdst;
    logic pdst_valid;
    rob_idx_t rob_idx;
  } mul_ctl_t;

  // 3:2 compressor over whole rows: sum and carry (shifted into place) of three rows.
  function automatic logic [255:0] csa(logic [127:0] x, logic [127:0] y, logic [127:0] z);
    logic [127:0] s;
    logic [127:0] c;
    s = x ^ y ^ z;
    c = {(x[126:0] & y[126:0]) | (x[126:0] & z[126:0]) | (y[126:0] & z[126:0]), 1'b0};
    return {s, c};
  endfunction

  // ---------------------------------------------------------------------------
  // M1: partial products and correction terms
  // ---------------------------------------------------------------------------
  logic [15:0][31:0] pp_d;
  xlen_t corr_a_d;
  xlen_t corr_b_d;
  mul_ctl_t ctl_d;
  logic m1_live;

  always_comb begin : p_m1
    logic a_signed;
    logic b_signed;
    a_signed = (in_op == MDU_MULH) || (in_op == MDU_MULHSU);
    b_signed = (in_op == MDU_MULH);
    for (int unsigned i = 0; i < 4; i++) begin
      for (int unsigned j = 0; j < 4; j++) begin
        pp_d[4*i+j] = 32'(in_a[16*i+:16]) * 32'(in_b[16*j+:16]);
      end
    end
    corr_a_d = (a_signed && in_a[63]) ? in_b : '0;
    corr_b_d = (b_signed && in_b[63]) ? in_a : '0;
    ctl_d.hi = (in_op == MDU_MULH) || (in_op == MDU_MULHSU) || (in_op == MDU_MULHU);
    ctl_d.op32 = in_op32;
    ctl_d.pdst = in_pdst;
    ctl_d.pdst_valid = in_pdst_valid;
    ctl_d.rob_idx = in_rob_idx;
    m1_live = in_valid && !is_killed(in_mask, kill);
  end

  logic m2_valid_q;
  br_mask_t m2_mask_q;
  mul_ctl_t m2_ctl_q;
  logic [15:0][31:0] m2_pp_q;
  xlen_t m2_corr_a_q;
  xlen_t m2_corr_b_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m2_valid_q <= 1'b0;
    end else begin
      m2_valid_q <= m1_live;
    end
  end

  always_ff @(posedge clk) begin
    if (m1_live) begin
      m2_mask_q <= in_mask & ~cleared;
      m2_ctl_q <= ctl_d;
      m2_pp_q <= pp_d;
      m2_corr_a_q <= corr_a_d;
      m2_corr_b_q <= corr_b_d;
    end
  end

  // ---------------------------------------------------------------------------
  // M2: rows and carry-save reduction (10 -> 7 -> 5 -> 4 -> 3 -> 2)
  // ---------------------------------------------------------------------------
  logic [PROD_ROWS-1:0][127:0] row;
  logic [127:0] m2_sum;
  logic [127:0] m2_carry;
  logic m2_live;

  // Product (i, j) has weight 16*(i+j). Products of even weight index k go to rows 0..2, of
  // odd k to rows 3..6; within a weight the m-th product (m counted from the lowest i) takes
  // row m or 3+m, so that no row holds two overlapping products.
  always_comb begin : p_m2_rows
    row = '0;
    for (int unsigned i = 0; i < 4; i++) begin
      for (int unsigned j = 0; j < 4; j++) begin
        int unsigned k;
        int unsigned m;
        int unsigned r;
        k = i + j;
        m = (k > 3) ? i - (k - 3) : i;
        r = (k % 2 == 0) ? m : 3 + m;
        row[r][16*k+:32] = m2_pp_q[4*i+j];
      end
    end
    // -(C << 64) = (~C << 64) + (1 << 64) (mod 2**128); both +1 terms are the constant row.
    row[7] = {~m2_corr_a_q, 64'b0};
    row[8] = {~m2_corr_b_q, 64'b0};
    row[9] = {62'b0, 2'b10, 64'b0};
  end

  always_comb begin : p_m2_tree
    logic [255:0] l1_0;
    logic [255:0] l1_1;
    logic [255:0] l1_2;
    logic [255:0] l2_0;
    logic [255:0] l2_1;
    logic [255:0] l3_0;
    logic [255:0] l4_0;
    logic [255:0] l5_0;
    // 10 rows -> 7: three compressors and row 9
    l1_0 = csa(row[0], row[1], row[2]);
    l1_1 = csa(row[3], row[4], row[5]);
    l1_2 = csa(row[6], row[7], row[8]);
    // 7 -> 5: l1_0 s/c, l1_1 s -> l2_0; l1_1 c, l1_2 s, l1_2 c -> l2_1; row 9 passes
    l2_0 = csa(l1_0[255:128], l1_0[127:0], l1_1[255:128]);
    l2_1 = csa(l1_1[127:0], l1_2[255:128], l1_2[127:0]);
    // 5 -> 4
    l3_0 = csa(l2_0[255:128], l2_0[127:0], l2_1[255:128]);
    // 4 -> 3
    l4_0 = csa(l3_0[255:128], l3_0[127:0], l2_1[127:0]);
    // 3 -> 2
    l5_0 = csa(l4_0[255:128], l4_0[127:0], row[9]);
    m2_sum = l5_0[255:128];
    m2_carry = l5_0[127:0];
    m2_live = m2_valid_q && !is_killed(m2_mask_q, kill);
  end

  logic m3_valid_q;
  br_mask_t m3_mask_q;
  mul_ctl_t m3_ctl_q;
  logic [127:0] m3_sum_q;
  logic [127:0] m3_carry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m3_valid_q <= 1'b0;
    end else begin
      m3_valid_q <= m2_live;
    end
  end

  always_ff @(posedge clk) begin
    if (m2_live) begin
      m3_mask_q <= m2_mask_q & ~cleared;
      m3_ctl_q <= m2_ctl_q;
      m3_sum_q <= m2_sum;
      m3_carry_q <= m2_carry;
    end
  end

  // ---------------------------------------------------------------------------
  // M3: carry-propagate addition and result selection
  // ---------------------------------------------------------------------------
  always_comb begin : p_m3
    logic lo_carry;
    xlen_t lo;
    xlen_t hi_carry0;
    xlen_t hi_carry1;
    (* unused *) logic unused_bit0;
    // Carry select of the upper half. The sum with a carry in is one adder: a 1 appended to
    // both addends carries into bit 0 of the upper part.
    {lo_carry, lo} = {1'b0, m3_sum_q[63:0]} + {1'b0, m3_carry_q[63:0]};
    hi_carry0 = m3_sum_q[127:64] + m3_carry_q[127:64];
    {hi_carry1, unused_bit0} = {m3_sum_q[127:64], 1'b1} + {m3_carry_q[127:64], 1'b1};
    if (m3_ctl_q.hi) begin
      res_data = lo_carry ? hi_carry1 : hi_carry0;
    end else if (m3_ctl_q.op32) begin
      res_data = sext32(lo[31:0]);
    end else begin
      res_data = lo;
    end
    res_valid = m3_valid_q && !is_killed(m3_mask_q, kill);
    m3_busy = m3_valid_q;
    res_pdst = m3_ctl_q.pdst;
    res_pdst_valid = m3_ctl_q.pdst_valid;
    res_rob_idx = m3_ctl_q.rob_idx;
    res_mask = m3_mask_q & ~cleared;
  end

endmodule
