// wh_fpu_pkg: formats, operations, request and result records of the FP execution units.
//
// Shared by the FMA pipe, the divide/square-root unit, the non-arithmetic unit and the
// conversion unit of rtl/fpu, and by their benches. Operands and results are raw 64-bit
// register values: a binary32 value is NaN-boxed (upper 32 bits all ones); a binary32
// operand that is not NaN-boxed reads as the canonical NaN. Integer operands and results
// (moves, conversions, compares, classify) are XLEN-bit values. The rounding mode in a
// request is always resolved (frm substituted for DYN before issue). No logic.
package wh_fpu_pkg;

  import wh_core_pkg::*;

  typedef logic [63:0] fp_reg_t;  // FP register value (binary64, or NaN-boxed binary32)

  // Format (fmt field of the OP-FP encoding)
  typedef enum logic [1:0] {
    FMT_S = 2'b00,
    FMT_D = 2'b01
  } fp_fmt_e;

  // Rounding mode (rm field, frm): DYN never reaches an execution unit
  typedef enum logic [2:0] {
    RM_RNE = 3'b000,
    RM_RTZ = 3'b001,
    RM_RDN = 3'b010,
    RM_RUP = 3'b011,
    RM_RMM = 3'b100,
    RM_DYN = 3'b111
  } fp_rm_e;

  // Accrued exception flags in fflags bit order (bit 4 NV ... bit 0 NX)
  typedef struct packed {
    logic nv;  // invalid operation
    logic dz;  // divide by zero
    logic of;  // overflow
    logic uf;  // underflow (tininess after rounding, inexact)
    logic nx;  // inexact
  } fp_flags_t;

  // Canonical quiet NaNs
  localparam logic [31:0] CANON_NAN_S = 32'h7FC0_0000;
  localparam logic [63:0] CANON_NAN_D = 64'h7FF8_0000_0000_0000;
  localparam logic [31:0] NAN_BOX = 32'hFFFF_FFFF;

  // ---------------------------------------------------------------------------
  // FMA pipe (P6 and P7): result = +-(a * b) +- c, rounded once
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    FMA_MADD  = 3'd0,  // a*b + c
    FMA_MSUB  = 3'd1,  // a*b - c
    FMA_NMSUB = 3'd2,  // -(a*b) + c
    FMA_NMADD = 3'd3,  // -(a*b) - c
    FMA_ADD   = 3'd4,  // a + b (the pipe multiplies a by 1.0)
    FMA_SUB   = 3'd5,  // a - b
    FMA_MUL   = 3'd6   // a * b (addend -0.0 for an exact zero sign)
  } fma_op_e;

  // Pipeline depth of the FMA pipe: an operation issued into stage 1 in cycle t has its
  // result on the pipe's output (the bypass) at the end of cycle t + FMA_LATENCY - 1. The
  // scheduler wakes FMA consumers with this latency.
  localparam int unsigned FMA_LATENCY = 4;

  // Which operand of an FP pair's tail takes the head's result (local forwarding)
  typedef enum logic [1:0] {
    TAIL_NONE = 2'd0,
    TAIL_A    = 2'd1,
    TAIL_B    = 2'd2,
    TAIL_C    = 2'd3
  } fp_tail_src_e;

  // Tags carried alongside every operation, killed and flushed like integer uops
  typedef struct packed {
    preg_t pdst;
    rob_idx_t rob_idx;
    br_mask_t br_mask;
  } fp_tag_t;

  typedef struct packed {
    logic valid;
    fma_op_e op;
    fp_fmt_e fmt;
    fp_rm_e rm;
    fp_reg_t a;
    fp_reg_t b;
    fp_reg_t c;
    fp_tag_t tag;
  } fma_req_t;

  // The tail of an FP pair: issued with its head, held in the pipe's waiting station, enters
  // stage 1 in the cycle the head's result is on the bypass (head issue + FMA_LATENCY),
  // with the head's result forwarded into the operand named by src. Its own other operands
  // are read at the head's issue. The port takes no new operation in that cycle.
  typedef struct packed {
    logic valid;
    fma_op_e op;
    fp_fmt_e fmt;
    fp_rm_e rm;
    fp_tail_src_e src;
    fp_reg_t a;
    fp_reg_t b;
    fp_reg_t c;
    fp_tag_t tag;
  } fma_tail_t;

  // Datapath of the FMA pipe (wh_fpu_fma_*). Both formats run in the binary64 layout: a
  // significand is 53 bits with the hidden bit on top (binary32 significands left-aligned,
  // their 29 low bits zero), an exponent is unbiased and signed. The sum is formed in a
  // window of FMA_WIN_W bits (bit 0 least significant):
  //   [FMA_WIN_W-1]              above the addend: the carry of an addition, the sign of a
  //                              subtraction
  //   [FMA_WIN_W-2:FMA_ADD_LSB]  the addend at zero alignment shift (53 bits)
  //   two bits between the addend and the product
  //   [FMA_ADD_LSB-3:FMA_PROD_LSB] the product (FMA_PROD_W bits)
  //   [FMA_PROD_LSB-1:0]         below the product: the last and guard bits of a product of
  //                              a subnormal and a normal operand minus a far smaller addend
  localparam int unsigned FMA_SIG_W = 53;
  localparam int unsigned FMA_EXP_W = 13;  // signed exponents of sums and products
  localparam int unsigned FMA_PROD_W = 2 * FMA_SIG_W;
  localparam int unsigned FMA_PROD_LSB = 2;
  localparam int unsigned FMA_ADD_LSB = FMA_PROD_LSB + FMA_PROD_W + 2;
  localparam int unsigned FMA_WIN_W = FMA_ADD_LSB + FMA_SIG_W + 1;
  localparam int unsigned FMA_POS_W = 8;  // bit positions in the window and shift amounts
  // Rows of the product's carry-save tree: 27 radix-4 Booth rows, the row of their negation
  // bits and the sign-extension constant; the tree runs FMA_TREE_S1_LEVELS levels of 3:2
  // compressors in stage 1 and the rest in stage 2
  localparam int unsigned FMA_BOOTH_DIGITS = (FMA_SIG_W + 2) / 2;
  localparam int unsigned FMA_TREE_ROWS = FMA_BOOTH_DIGITS + 2;
  localparam int unsigned FMA_TREE_S1_LEVELS = 1;
  // Normalized significand out of stage 4's shifter: 53 bits, guard bit, one more bit
  localparam int unsigned FMA_NORM_W = FMA_SIG_W + 2;

  typedef logic [FMA_SIG_W-1:0] fma_sig_t;
  typedef logic signed [FMA_EXP_W-1:0] fma_exp_t;
  typedef logic [FMA_WIN_W-1:0] fma_win_t;
  typedef logic [FMA_POS_W-1:0] fma_pos_t;

  // An operand of the FMA datapath after decode
  typedef struct packed {
    logic sign;
    fma_exp_t exp;  // unbiased; the minimum normal exponent for a subnormal or zero
    fma_sig_t sig;  // hidden bit included (zero for a subnormal or zero)
    logic zero;
    logic infinity;
    logic nan;
    logic snan;
  } fma_opnd_t;

  // Result fixed in stage 1 (NaN, infinity, invalid operation), selected in stage 4
  typedef struct packed {
    logic valid;
    logic nan;   // canonical NaN; else an infinity of sign inf_sign
    logic inf_sign;
    logic nv;
  } fma_special_t;

  // Rounding control carried from stage 1 to stage 4
  typedef struct packed {
    fp_fmt_e fmt;
    fp_rm_e rm;
    logic sign;  // sign of +-(a*b); from stage 4 on the result's (the addend's if larger)
    logic zero_sign;  // sign of an exact zero result
    fma_special_t special;
  } fma_rnd_ctl_t;

  // Rows left after `levels` levels of 3:2 compressors on `rows` rows (each level takes the
  // rows in groups of three; one or two rows left over pass to the next level). Evaluated at
  // elaboration only.
  function automatic int unsigned fma_tree_rows(int unsigned rows, int unsigned levels);
    int unsigned n;
    n = rows;
    for (int unsigned l = 0; l < levels; l++) begin
      if (n > 2) begin
        n = 2 * (n / 3) + (n % 3);
      end
    end
    return n;
  endfunction

  // Levels of 3:2 compressors that reduce `rows` rows to two. Evaluated at elaboration only.
  function automatic int unsigned fma_tree_levels(int unsigned rows);
    int unsigned n;
    int unsigned levels;
    n = rows;
    levels = 0;
    while (n > 2) begin
      n = 2 * (n / 3) + (n % 3);
      levels++;
    end
    return levels;
  endfunction

  // Carry-save addition of three window rows: {sum, carry} with the carry shifted into place
  // (modulo 2**FMA_WIN_W)
  typedef fma_win_t [1:0] fma_csa_t;

  function automatic fma_csa_t fma_csa(fma_win_t x, fma_win_t y, fma_win_t z);
    fma_csa_t r;
    r[1] = x ^ y ^ z;
    r[0] = {(x[FMA_WIN_W-2:0] & y[FMA_WIN_W-2:0]) | (x[FMA_WIN_W-2:0] & z[FMA_WIN_W-2:0]) |
            (y[FMA_WIN_W-2:0] & z[FMA_WIN_W-2:0]), 1'b0};
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Divide and square root (P7): iterative, one operation in flight
  // ---------------------------------------------------------------------------
  typedef enum logic [0:0] {
    DS_DIV  = 1'b0,
    DS_SQRT = 1'b1
  } divsqrt_op_e;

  typedef struct packed {
    logic valid;
    divsqrt_op_e op;
    fp_fmt_e fmt;
    fp_rm_e rm;
    fp_reg_t a;
    fp_reg_t b;
    fp_tag_t tag;
  } divsqrt_req_t;

  // Latency of the divide and square-root unit: an operation in req_i in cycle t has res_o
  // valid in cycle t + DIVSQRT_LATENCY_S (binary32) or _D (binary64); a division by a
  // power of two skips the recurrence (_POW2), special operands end at once (_SPECIAL)
  localparam int unsigned DIVSQRT_LATENCY_S = 13;
  localparam int unsigned DIVSQRT_LATENCY_D = 20;
  localparam int unsigned DIVSQRT_LATENCY_POW2 = 6;
  localparam int unsigned DIVSQRT_LATENCY_SPECIAL = 3;

  // ---------------------------------------------------------------------------
  // Non-arithmetic operations (P6) and conversions and moves (P6 to integer, P7 from)
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    MISC_SGNJ   = 4'd0,
    MISC_SGNJN  = 4'd1,
    MISC_SGNJX  = 4'd2,
    MISC_MIN    = 4'd3,
    MISC_MAX    = 4'd4,
    MISC_EQ     = 4'd5,   // integer result
    MISC_LT     = 4'd6,   // integer result
    MISC_LE     = 4'd7,   // integer result
    MISC_CLASS  = 4'd8,   // integer result
    MISC_MV_X_F = 4'd9,   // FMV.X.W / FMV.X.D: integer result, no flags
    MISC_MV_F_X = 4'd10   // FMV.W.X / FMV.D.X: FP result from the integer operand a
  } misc_op_e;

  // Integer format of a conversion (rs2 field of FCVT)
  typedef enum logic [1:0] {
    INT_W  = 2'b00,
    INT_WU = 2'b01,
    INT_L  = 2'b10,
    INT_LU = 2'b11
  } int_fmt_e;

  typedef enum logic [1:0] {
    CVT_F_F = 2'd0,  // FCVT.S.D / FCVT.D.S: to fmt from the other format
    CVT_X_F = 2'd1,  // FCVT.{W,WU,L,LU}.{S,D}: integer result
    CVT_F_X = 2'd2   // FCVT.{S,D}.{W,WU,L,LU}: FP result from the integer operand a
  } cvt_op_e;

  // Latency of the non-arithmetic unit: an operation in req_i in cycle t has res_o valid in
  // cycle t + MISC_LATENCY (operand decode and magnitude compare, then result selection)
  localparam int unsigned MISC_LATENCY = 2;

  // Field layout of the operand decode shared by the non-arithmetic, conversion and
  // divide/square-root units (wh_fpu_misc_class): both formats in the binary64 layout
  localparam int unsigned EXP_D_BITS = 11;
  localparam int unsigned FRAC_D_BITS = 52;
  localparam int unsigned EXP_S_BITS = 8;
  localparam int unsigned FRAC_S_BITS = 23;
  localparam int unsigned BIAS_D = 1023;
  localparam int unsigned BIAS_S = 127;
  typedef logic [EXP_D_BITS-1:0] exp_d_t;
  typedef logic [FRAC_D_BITS-1:0] frac_d_t;

  // Class of a decoded operand
  typedef struct packed {
    logic zero;
    logic subnormal;
    logic normal;
    logic infinity;
    logic nan;
    logic snan;  // signalling NaN (nan is also set)
  } fp_class_t;

  // FCLASS result: bit positions of the 10-bit one-hot mask
  localparam int unsigned FCLASS_BITS = 10;
  localparam int unsigned FCLASS_NEG_INF = 0;
  localparam int unsigned FCLASS_NEG_NORM = 1;
  localparam int unsigned FCLASS_NEG_SUB = 2;
  localparam int unsigned FCLASS_NEG_ZERO = 3;
  localparam int unsigned FCLASS_POS_ZERO = 4;
  localparam int unsigned FCLASS_POS_SUB = 5;
  localparam int unsigned FCLASS_POS_NORM = 6;
  localparam int unsigned FCLASS_POS_INF = 7;
  localparam int unsigned FCLASS_SNAN = 8;
  localparam int unsigned FCLASS_QNAN = 9;

  typedef struct packed {
    logic valid;
    misc_op_e op;
    fp_fmt_e fmt;
    fp_reg_t a;  // FP operand, or the integer operand of MISC_MV_F_X
    fp_reg_t b;
    fp_tag_t tag;
  } misc_req_t;

  typedef struct packed {
    logic valid;
    cvt_op_e op;
    fp_fmt_e fmt;  // destination format of CVT_F_F and CVT_F_X, source format of CVT_X_F
    int_fmt_e ifmt;
    fp_rm_e rm;
    fp_reg_t a;  // FP operand, or the integer operand of CVT_F_X
    fp_tag_t tag;
  } cvt_req_t;

  // Latency of the conversion unit: an operation in req_i in cycle t has res_o valid in
  // cycle t + CVT_LATENCY (decode and integer magnitude; shift, sticky and rounding)
  localparam int unsigned CVT_LATENCY = 2;

  // ---------------------------------------------------------------------------
  // Result of every unit: FP value (NaN-boxed for binary32) or XLEN integer value
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic valid;
    logic to_int;  // data goes to the integer register file
    fp_reg_t data;
    fp_flags_t flags;
    fp_tag_t tag;
  } fp_res_t;

endpackage
