// wh_execute_div: iterative radix-4 divider for DIV, DIVU, REM, REMU and their W forms.
//
// Function: accept (EX): operands extended (W forms from bit 31, signed or unsigned), their
//   magnitudes and signs registered; NORM: leading-zero counts za, zb of the magnitudes and
//   three times the divisor; a zero divisor or za > zb goes to FIN directly, otherwise the
//   divisor and its triple are aligned to the dividend (shifted by zb - za rounded down to
//   even) and ITER runs (zb - za) / 2 + 1 restoring steps of two quotient bits, comparing the
//   remainder with 1, 2 and 3 times the divisor in parallel; FIN forms the result (divide by
//   zero: quotient all ones, remainder the dividend; otherwise signs applied; W forms
//   sign-extend bit 31) and hands it to R_MDU when the multiplier's M3 stage is empty
//   (port_free), sending div_wakeup in the same cycle. Kill and flush abort the divide in any
//   state; cleared mask bits are removed every cycle.
// Latency: accept in e, FIN in e + 2 + m (m = steps, 0 when the quotient is 0), result in
//   R_MDU one cycle after the FIN cycle in which the port is free. At most e + 35 (m = 32).
// Handshakes: idle (div_ready) high when a divide can be accepted; start only when idle.
module wh_execute_div (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Start (EX stage of P3)
  input logic start,
  input wh_core_pkg::mdu_op_e start_op,
  input logic start_op32,
  input wh_isa_pkg::xlen_t start_a,
  input wh_isa_pkg::xlen_t start_b,
  input wh_core_pkg::preg_t start_pdst,
  input logic start_pdst_valid,
  input wh_core_pkg::rob_idx_t start_rob_idx,
  input wh_core_pkg::br_mask_t start_mask,
  output logic idle,
  // Kill, flush and mask bits cleared in this cycle
  input wh_execute_pkg::exe_kill_t kill,
  input wh_core_pkg::br_mask_t cleared,
  // Result in FIN; taken into R_MDU at the end of a cycle with port_free
  input logic port_free,
  output logic res_valid,
  output wh_isa_pkg::xlen_t res_data,
  output wh_core_pkg::preg_t res_pdst,
  output logic res_pdst_valid,
  output wh_core_pkg::rob_idx_t res_rob_idx,
  output wh_core_pkg::br_mask_t res_mask
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_execute_pkg::*;

  // Width of three times a 64-bit divisor, and of the step counter (at most 31 after the
  // first step)
  localparam int unsigned DIV3_BITS = XLEN + 2;
  localparam int unsigned STEP_COUNT_BITS = 5;
  // One radix-4 step compares with the divisor times 1, 2, 3: one bit beyond the triple
  localparam int unsigned CMP_BITS = DIV3_BITS + 1;

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_NORM,
    DIV_ITER,
    DIV_FIN
  } div_state_e;

  // Leading zeros of a 64-bit value (64 for zero), as a tree: each node of two halves with
  // counts cl (left, upper) and cr is zero when both are, else cl when the upper half is not
  // zero, else half + cr.
  function automatic logic [6:0] clz64(xlen_t x);
    logic [31:0][1:0] c1;
    logic [15:0][2:0] c2;
    logic [7:0][3:0] c3;
    logic [3:0][4:0] c4;
    logic [1:0][5:0] c5;
    for (int unsigned i = 0; i < 32; i++) begin
      c1[i] = x[2*i+1] ? 2'd0 : (x[2*i] ? 2'd1 : 2'd2);
    end
    for (int unsigned i = 0; i < 16; i++) begin
      c2[i] = c1[2*i+1][1] ? {1'b0, 2'b10} + {1'b0, c1[2*i]} : {1'b0, c1[2*i+1]};
    end
    for (int unsigned i = 0; i < 8; i++) begin
      c3[i] = c2[2*i+1][2] ? {1'b0, 3'b100} + {1'b0, c2[2*i]} : {1'b0, c2[2*i+1]};
    end
    for (int unsigned i = 0; i < 4; i++) begin
      c4[i] = c3[2*i+1][3] ? {1'b0, 4'b1000} + {1'b0, c3[2*i]} : {1'b0, c3[2*i+1]};
    end
    for (int unsigned i = 0; i < 2; i++) begin
      c5[i] = c4[2*i+1][4] ? {1'b0, 5'b10000} + {1'b0, c4[2*i]} : {1'b0, c4[2*i+1]};
    end
    return c5[1][5] ? {1'b0, 6'b100000} + {1'b0, c5[0]} : {1'b0, c5[1]};
  endfunction

  div_state_e state_q;
  div_state_e state_d;
  br_mask_t mask_q;
  // Datapath
  logic want_rem_q;
  logic op32_q;
  logic q_neg_q;
  logic r_neg_q;
  logic div_zero_q;
  xlen_t dividend_q;  // extended dividend (remainder of a divide by zero)
  xlen_t rem_q;
  xlen_t divisor_q;
  // Three times the aligned divisor: up to 66 bits
  logic [DIV3_BITS-1:0] divisor3_q;
  xlen_t quot_q;
  logic [STEP_COUNT_BITS-1:0] count_q;
  preg_t pdst_q;
  logic pdst_valid_q;
  rob_idx_t rob_idx_q;

  logic killed;
  logic finish;

  always_comb begin : p_control
    killed = is_killed(mask_q, kill);
    idle = (state_q == DIV_IDLE);
    finish = (state_q == DIV_FIN) && port_free && !killed;
  end

  // ---------------------------------------------------------------------------
  // Accept: extension, magnitudes, signs
  // ---------------------------------------------------------------------------
  logic acc_signed;
  logic acc_want_rem;
  xlen_t acc_a;
  xlen_t acc_b;
  logic acc_a_neg;
  logic acc_b_neg;
  xlen_t acc_a_mag;
  xlen_t acc_b_mag;

  always_comb begin : p_accept
    acc_signed = (start_op == MDU_DIV) || (start_op == MDU_REM);
    acc_want_rem = (start_op == MDU_REM) || (start_op == MDU_REMU);
    if (start_op32) begin
      acc_a = acc_signed ? sext32(start_a[31:0]) : {32'b0, start_a[31:0]};
      acc_b = acc_signed ? sext32(start_b[31:0]) : {32'b0, start_b[31:0]};
    end else begin
      acc_a = start_a;
      acc_b = start_b;
    end
    acc_a_neg = acc_signed && acc_a[63];
    acc_b_neg = acc_signed && acc_b[63];
    acc_a_mag = acc_a_neg ? -acc_a : acc_a;
    acc_b_mag = acc_b_neg ? -acc_b : acc_b;
  end

  // ---------------------------------------------------------------------------
  // NORM, ITER, FIN datapath
  // ---------------------------------------------------------------------------
  logic [6:0] za;
  logic [6:0] zb;
  logic [5:0] diff;
  logic [5:0] shift;
  logic short_cut;
  logic [DIV3_BITS-1:0] triple;
  logic [CMP_BITS-1:0] step1;
  logic [CMP_BITS-1:0] step2;
  logic [CMP_BITS-1:0] step3;
  logic [1:0] digit;
  xlen_t rem_next;
  xlen_t q_final;
  xlen_t r_final;
  xlen_t result;

  // NORM: the quotient has at most zb - za + 1 bits; an even shift of the divisor gives
  // (zb - za) / 2 + 1 two-bit digits, and the remainder stays below four times the aligned
  // divisor (so one digit of 0..3 is enough at each step)
  always_comb begin : p_norm
    za = clz64(rem_q);
    zb = clz64(divisor_q);
    short_cut = div_zero_q || (za > zb);
    diff = 6'(zb - za);  // za <= zb <= 63 here
    shift = diff & ~6'd1;
    triple = {2'b0, divisor_q} + {1'b0, divisor_q, 1'b0};
  end

  // ITER: the three trial subtractions in parallel; the largest multiple that fits is the
  // digit, and its difference the new remainder
  always_comb begin : p_step
    step1 = {(CMP_BITS - XLEN)'(0), rem_q} - {(CMP_BITS - XLEN)'(0), divisor_q};
    step2 = {(CMP_BITS - XLEN)'(0), rem_q} - {(CMP_BITS - XLEN - 1)'(0), divisor_q, 1'b0};
    step3 = {(CMP_BITS - XLEN)'(0), rem_q} - {1'b0, divisor3_q};
    if (!step3[CMP_BITS-1]) begin
      digit = 2'd3;
      rem_next = step3[XLEN-1:0];
    end else if (!step2[CMP_BITS-1]) begin
      digit = 2'd2;
      rem_next = step2[XLEN-1:0];
    end else if (!step1[CMP_BITS-1]) begin
      digit = 2'd1;
      rem_next = step1[XLEN-1:0];
    end else begin
      digit = 2'd0;
      rem_next = rem_q;
    end
  end

  always_comb begin : p_result_form
    q_final = div_zero_q ? '1 : (q_neg_q ? -quot_q : quot_q);
    r_final = div_zero_q ? dividend_q : (r_neg_q ? -rem_q : rem_q);
    result = want_rem_q ? r_final : q_final;
    if (op32_q) begin
      result = sext32(result[31:0]);
    end
  end

  always_comb begin : p_next_state
    state_d = state_q;
    case (state_q)
      DIV_IDLE: if (start) state_d = DIV_NORM;
      DIV_NORM: state_d = short_cut ? DIV_FIN : DIV_ITER;
      DIV_ITER: if (count_q == '0) state_d = DIV_FIN;
      DIV_FIN: if (port_free) state_d = DIV_IDLE;
      default: state_d = DIV_IDLE;
    endcase
    if (state_q != DIV_IDLE && killed) begin
      state_d = DIV_IDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= DIV_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk) begin
    if (idle && start) begin
      mask_q <= start_mask & ~cleared;
      want_rem_q <= acc_want_rem;
      op32_q <= start_op32;
      q_neg_q <= acc_a_neg != acc_b_neg;
      r_neg_q <= acc_a_neg;
      div_zero_q <= (acc_b == '0);
      dividend_q <= acc_a;
      rem_q <= acc_a_mag;
      divisor_q <= acc_b_mag;
      pdst_q <= start_pdst;
      pdst_valid_q <= start_pdst_valid;
      rob_idx_q <= start_rob_idx;
    end else begin
      mask_q <= mask_q & ~cleared;
      case (state_q)
        DIV_NORM: begin
          quot_q <= '0;
          if (!short_cut) begin
            divisor_q <= divisor_q << shift;
            divisor3_q <= triple << shift;
            count_q <= shift[5:1];
          end
        end
        DIV_ITER: begin
          quot_q <= {quot_q[XLEN-3:0], digit};
          rem_q <= rem_next;
          // Exact: the low bits shifted out are the zeros of the alignment
          divisor_q <= divisor_q >> 2;
          divisor3_q <= divisor3_q >> 2;
          count_q <= count_q - 1'b1;
        end
        DIV_IDLE, DIV_FIN: ;
        default: ;
      endcase
    end
  end

  always_comb begin : p_result
    res_valid = finish;
    res_data = result;
    res_pdst = pdst_q;
    res_pdst_valid = pdst_valid_q;
    res_rob_idx = rob_idx_q;
    res_mask = mask_q & ~cleared;
  end

endmodule
