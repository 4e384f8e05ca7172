// tb_execute_ref_pkg: reference computations for the execute benches, written from the ISA
// manual (RV64I, RV64M) and from the execute chapter of the specification (branch rules,
// divider iteration count). They use the simulator's own integer arithmetic (signed and
// unsigned 64- and 128-bit operators, / and %), not the structure of the RTL.
package tb_execute_ref_pkg;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  typedef longint signed s64_t;
  typedef longint unsigned u64_t;

  function automatic xlen_t sx32(logic [31:0] v);
    return xlen_t'(s64_t'($signed(v)));
  endfunction

  // RV64I register-register and register-immediate operations (b is rs2 or the immediate).
  function automatic xlen_t ref_alu(alu_op_e op, logic op32, xlen_t a, xlen_t b);
    s64_t sa;
    s64_t sb;
    int signed a32;
    int unsigned ua32;
    int unsigned sh;
    sa = s64_t'(a);
    sb = s64_t'(b);
    a32 = int'(a[31:0]);
    ua32 = a[31:0];
    if (op32) begin
      sh = int'(b[4:0]);
      case (op)
        ALU_ADD: return sx32(32'(a32 + int'(b[31:0])));
        ALU_SUB: return sx32(32'(a32 - int'(b[31:0])));
        ALU_SLL: return sx32(32'(ua32 << sh));
        ALU_SRL: return sx32(32'(ua32 >> sh));
        ALU_SRA: return sx32(32'(a32 >>> sh));
        default: return 'x;
      endcase
    end
    sh = int'(b[5:0]);
    case (op)
      ALU_ADD: return xlen_t'(sa + sb);
      ALU_SUB: return xlen_t'(sa - sb);
      ALU_SLL: return a << sh;
      ALU_SLT: return (sa < sb) ? 64'd1 : 64'd0;
      ALU_SLTU: return (u64_t'(a) < u64_t'(b)) ? 64'd1 : 64'd0;
      ALU_XOR: return a ^ b;
      ALU_SRL: return a >> sh;
      ALU_SRA: return xlen_t'(sa >>> sh);
      ALU_OR: return a | b;
      ALU_AND: return a & b;
      default: return 'x;
    endcase
  endfunction

  // RV64M multiplies: the 128-bit product of the operands read as signed or unsigned.
  function automatic xlen_t ref_mul(mdu_op_e op, logic op32, xlen_t a, xlen_t b);
    logic signed [127:0] pa;
    logic signed [127:0] pb;
    logic signed [127:0] p;
    pa = (op == MDU_MULH || op == MDU_MULHSU) ? 128'(s64_t'(a)) : $signed({64'b0, a});
    pb = (op == MDU_MULH) ? 128'(s64_t'(b)) : $signed({64'b0, b});
    p = pa * pb;
    if (op32) return sx32(p[31:0]);
    if (op == MDU_MUL) return p[63:0];
    return p[127:64];
  endfunction

  // RV64M divides with the ISA manual's table for division by zero and overflow.
  function automatic xlen_t ref_div(mdu_op_e op, logic op32, xlen_t a, xlen_t b);
    logic is_signed;
    logic is_rem;
    is_signed = (op == MDU_DIV) || (op == MDU_REM);
    is_rem = (op == MDU_REM) || (op == MDU_REMU);
    if (op32) begin
      int signed sa32;
      int signed sb32;
      int unsigned ua32;
      int unsigned ub32;
      sa32 = int'(a[31:0]);
      sb32 = int'(b[31:0]);
      ua32 = a[31:0];
      ub32 = b[31:0];
      if (ub32 == 0) return is_rem ? sx32(a[31:0]) : '1;
      if (is_signed) begin
        if (sa32 == int'(32'h8000_0000) && sb32 == -1) begin
          return is_rem ? 64'd0 : sx32(32'h8000_0000);
        end
        return is_rem ? sx32(32'(sa32 % sb32)) : sx32(32'(sa32 / sb32));
      end
      return is_rem ? sx32(32'(ua32 % ub32)) : sx32(32'(ua32 / ub32));
    end
    if (b == 0) return is_rem ? a : '1;
    if (is_signed) begin
      if (a == 64'h8000_0000_0000_0000 && b == '1) begin
        return is_rem ? 64'd0 : a;
      end
      return is_rem ? xlen_t'(s64_t'(a) % s64_t'(b)) : xlen_t'(s64_t'(a) / s64_t'(b));
    end
    return is_rem ? xlen_t'(u64_t'(a) % u64_t'(b)) : xlen_t'(u64_t'(a) / u64_t'(b));
  endfunction

  function automatic int unsigned leading_zeros(xlen_t v);
    for (int i = 63; i >= 0; i--) begin
      if (v[i]) return 63 - i;
    end
    return 64;
  endfunction

  // Divider steps from the execute chapter: the quotient has at most n = zb - za + 1
  // non-zero bits on the operand magnitudes (after the W-form extension), and the radix-4
  // divider makes ceil(n / 2) = (zb - za) / 2 + 1 steps of two bits; 0 for a zero divisor or
  // a dividend below the divisor's leading one (za > zb).
  function automatic int unsigned ref_div_iterations(mdu_op_e op, logic op32, xlen_t a, xlen_t b);
    logic is_signed;
    xlen_t ea;
    xlen_t eb;
    int unsigned za;
    int unsigned zb;
    is_signed = (op == MDU_DIV) || (op == MDU_REM);
    ea = op32 ? (is_signed ? sx32(a[31:0]) : {32'b0, a[31:0]}) : a;
    eb = op32 ? (is_signed ? sx32(b[31:0]) : {32'b0, b[31:0]}) : b;
    if (is_signed && ea[63]) ea = -ea;
    if (is_signed && eb[63]) eb = -eb;
    if (eb == 0) return 0;
    za = leading_zeros(ea);
    zb = leading_zeros(eb);
    if (za > zb) return 0;
    return ((zb - za) >> 1) + 1;
  endfunction

  // Branch evaluation: the execute chapter's rules.
  typedef struct {
    logic taken;
    vaddr_t target;
    logic mispredict;
    cfi_type_e cfi;
    xlen_t link;
  } ref_branch_t;

  function automatic ref_branch_t ref_branch(br_op_e op, xlen_t a, xlen_t b, vaddr_t pc,
                                             logic [31:0] imm, logic pred_taken, vaddr_t pred_next,
                                             logic is_rvc, areg_t rd, areg_t rs1);
    ref_branch_t r;
    s64_t simm;
    logic rd_link;
    logic rs1_link;
    simm = s64_t'($signed(imm));
    case (op)
      BR_BEQ: r.taken = (a == b);
      BR_BNE: r.taken = (a != b);
      BR_BLT: r.taken = s64_t'(a) < s64_t'(b);
      BR_BGE: r.taken = s64_t'(a) >= s64_t'(b);
      BR_BLTU: r.taken = u64_t'(a) < u64_t'(b);
      BR_BGEU: r.taken = u64_t'(a) >= u64_t'(b);
      default: r.taken = 1'b1;
    endcase
    if (op == BR_JALR) begin
      r.target = xlen_t'(s64_t'(a) + simm) & ~64'd1;
    end else begin
      r.target = xlen_t'(s64_t'(pc) + simm);
    end
    if (r.taken) begin
      r.mispredict = !pred_taken || ((r.target | 64'd1) != (pred_next | 64'd1));  // bit 0 ignored
    end else begin
      r.mispredict = pred_taken;
    end
    rd_link = (rd == 1) || (rd == 5);
    rs1_link = (rs1 == 1) || (rs1 == 5);
    if (op == BR_JAL) r.cfi = rd_link ? CFI_CALL : CFI_JAL;
    else if (op == BR_JALR) r.cfi = rd_link ? CFI_CALL : (rs1_link ? CFI_RET : CFI_JALR);
    else r.cfi = CFI_BRANCH;
    r.link = pc + (is_rvc ? 64'd2 : 64'd4);
    return r;
  endfunction

  // Random operand with a bias towards the corner values.
  function automatic xlen_t rand_operand();
    int unsigned k;
    k = $urandom_range(0, 15);
    case (k)
      0: return 64'd0;
      1: return '1;
      2: return 64'h8000_0000_0000_0000;
      3: return 64'h7FFF_FFFF_FFFF_FFFF;
      4: return 64'h0000_0000_8000_0000;
      5: return 64'hFFFF_FFFF_8000_0000;
      6: return 64'h0000_0000_7FFF_FFFF;
      7: return 64'h0000_0000_FFFF_FFFF;
      8: return 64'(unsigned'($urandom_range(0, 7)));
      9: return xlen_t'(-s64_t'($urandom_range(1, 7)));
      10: return {32'b0, $urandom()};
      11: return {{32{1'b1}}, $urandom()};
      12: return {$urandom(), $urandom()} >> $urandom_range(0, 63);
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

endpackage
