// wh_execute_brcheck: branch evaluation of the branch unit and of lane 0's branch tails.
//
// Function: direction of BEQ/BNE/BLT/BGE/BLTU/BGEU (JAL and JALR always taken); target
//   pc + imm, or (rs1 + imm) with bit 0 cleared for JALR; whether the target equals the
//   predicted next PC in bits 63:1 (target_ok, computed from the addends without the sum, so
//   that the mispredict does not wait for the adder's carry chain); mispredict (taken and not
//   predicted taken or to another target, or not taken and predicted taken); the CFI type for
//   the front end (call: rd is x1/x5; return: JALR reading x1/x5 without writing them); and
//   the link value pc + 2 (RVC) or pc + 4. No exception: every target is even with C.
// Latency: combinational, in EX.
module wh_execute_brcheck (
  // Instruction
  input wh_core_pkg::br_op_e op,
  input logic is_rvc,
  input wh_isa_pkg::areg_t rd,
  input wh_isa_pkg::areg_t rs1,
  input logic pred_taken,
  // Operands: rs1, rs2 values; PC, sign-extended immediate, predicted next PC (from the FTQ)
  input wh_isa_pkg::xlen_t a,
  input wh_isa_pkg::xlen_t b,
  input wh_core_pkg::vaddr_t pc,
  input wh_isa_pkg::xlen_t imm,
  input wh_core_pkg::vaddr_t pred_next,
  // Results
  output logic taken,
  output wh_core_pkg::vaddr_t target,
  output logic mispredict,
  output wh_core_pkg::cfi_type_e cfi_type,
  output wh_isa_pkg::xlen_t link
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  // True when x + y equals k in bits 63:1. If the sum equals k, the carry into bit i (i >= 2)
  // is implied by bit i-1 of x, y and k alone; bit 0 is not compared, so the carry into bit 1
  // is the real one.
  function automatic logic sum_equals(xlen_t x, xlen_t y, xlen_t k);
    logic [63:1] carry;
    logic [63:1] match;
    carry[1] = x[0] & y[0];
    for (int unsigned i = 2; i < 64; i++) begin
      carry[i] = (x[i-1] & y[i-1]) | ((x[i-1] ^ y[i-1]) & ~k[i-1]);
    end
    match = ~(x[63:1] ^ y[63:1] ^ k[63:1] ^ carry);
    return match == '1;
  endfunction

  function automatic logic is_link_reg(areg_t r);
    return (r == 5'd1) || (r == 5'd5);
  endfunction

  logic is_jalr;
  logic eq;
  logic lt;
  logic ltu;
  xlen_t base;
  logic target_ok;

  always_comb begin : p_direction
    eq = (a == b);
    lt = $signed(a) < $signed(b);
    ltu = a < b;
    case (op)
      BR_BEQ: taken = eq;
      BR_BNE: taken = !eq;
      BR_BLT: taken = lt;
      BR_BGE: taken = !lt;
      BR_BLTU: taken = ltu;
      BR_BGEU: taken = !ltu;
      BR_JAL, BR_JALR: taken = 1'b1;
      default: taken = 1'b0;
    endcase
  end

  always_comb begin : p_target
    is_jalr = (op == BR_JALR);
    base = is_jalr ? a : pc;
    target = base + imm;
    target[0] = 1'b0;
    target_ok = sum_equals(base, imm, pred_next);
    mispredict = taken ? (!pred_taken || !target_ok) : pred_taken;
    link = pc + (is_rvc ? 64'd2 : 64'd4);
  end

  always_comb begin : p_cfi_type
    if (op == BR_JAL) begin
      cfi_type = is_link_reg(rd) ? CFI_CALL : CFI_JAL;
    end else if (is_jalr) begin
      if (is_link_reg(rd)) begin
        cfi_type = CFI_CALL;
      end else if (is_link_reg(rs1)) begin
        cfi_type = CFI_RET;
      end else begin
        cfi_type = CFI_JALR;
      end
    end else begin
      cfi_type = CFI_BRANCH;
    end
  end

endmodule
