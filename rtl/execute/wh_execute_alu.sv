// wh_execute_alu: single-cycle integer ALU of lanes 0 and 1 (combinational).
//
// Function: ADD, SUB, SLL, SLT, SLTU, XOR, SRL, SRA, OR, AND on 64-bit operands; with op32 the
//   W forms (ADDW, SUBW, SLLW, SRLW, SRAW and their immediate forms) compute on the low 32 bits
//   with a 5-bit shift amount and sign-extend bit 31. The shift amount is b[5:0] (b[4:0] for W).
// Latency: combinational, in the EX stage after the bypass multiplexer.
module wh_execute_alu (
  // Operation
  input wh_core_pkg::alu_op_e op,
  input logic op32,
  // Operands
  input wh_isa_pkg::xlen_t a,
  input wh_isa_pkg::xlen_t b,
  // Result
  output wh_isa_pkg::xlen_t result
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_execute_pkg::sext32;

  logic sub;
  logic carry;
  xlen_t sum;
  (* unused *) logic unused_bit0;
  logic less_signed;
  logic less_unsigned;
  logic [5:0] shamt;
  xlen_t sll_res;
  xlen_t srl_res;
  xlen_t sra_res;

  // One adder: a + b, or a + ~b + 1 for SUB, SLT and SLTU. For a subtraction the carry out is
  // set when a >= b unsigned.
  always_comb begin : p_adder
    sub = (op == ALU_SUB) || (op == ALU_SLT) || (op == ALU_SLTU);
    // The carry in of the subtraction enters as a 1 appended to both addends.
    {carry, sum, unused_bit0} = {1'b0, a, sub} + {1'b0, sub ? ~b : b, sub};
    less_unsigned = !carry;
    less_signed = (a[63] != b[63]) ? a[63] : sum[63];
  end

  // Shifter. W forms shift the low word: SRLW zero-fills from bit 31, SRAW sign-fills.
  always_comb begin : p_shifter
    shamt = op32 ? {1'b0, b[4:0]} : b[5:0];
    sll_res = a << shamt;
    if (op32) begin
      srl_res = {32'b0, a[31:0] >> shamt[4:0]};
      sra_res = sext32($signed(a[31:0]) >>> shamt[4:0]);
    end else begin
      srl_res = a >> shamt;
      sra_res = xlen_t'($signed(a) >>> shamt);
    end
  end

  always_comb begin : p_result
    case (op)
      ALU_ADD, ALU_SUB: result = sum;
      ALU_SLL: result = sll_res;
      ALU_SLT: result = {63'b0, less_signed};
      ALU_SLTU: result = {63'b0, less_unsigned};
      ALU_XOR: result = a ^ b;
      ALU_SRL: result = srl_res;
      ALU_SRA: result = sra_res;
      ALU_OR: result = a | b;
      ALU_AND: result = a & b;
      default: result = sum;
    endcase
    if (op32) begin
      result = sext32(result[31:0]);
    end
  end

endmodule
