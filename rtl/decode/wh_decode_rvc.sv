// wh_decode_rvc: expansion of an RV64C parcel into its 32-bit equivalent.
//
// Function: the 32-bit instruction that a compressed parcel expands to (RVC listings
//   of the unprivileged manual), or reserved = 1 for a reserved or unsupported code
//   point: the all-zero parcel and C.ADDI4SPN with nzuimm = 0, C.ADDIW with rd = x0,
//   C.ADDI16SP and C.LUI with a zero immediate, C.LWSP/C.LDSP with rd = x0, C.JR with
//   rs1 = x0, quadrant 0 funct3 = 100 and the two reserved CA forms after C.SUBW/C.ADDW.
//   The D-extension forms C.FLD, C.FSD, C.FLDSP, C.FSDSP expand to FLD and FSD (f0 is a
//   valid C.FLDSP destination); whether F and D are enabled is decided on the expansion.
//   HINT code points expand to the instruction they are encoded as. insn_o is 0 when
//   reserved.
// Latency: combinational.
// Handshakes: none.
module wh_decode_rvc (
  // Compressed parcel (bits 1:0 are not 11)
  input  logic                [15:0] parcel_i,
  // Expansion
  output wh_isa_pkg::insn_t          insn_o,
  output logic                       reserved_o
);
  import wh_isa_pkg::*;

  localparam areg_t X0 = 5'd0;
  localparam areg_t X1 = 5'd1;
  localparam areg_t X2 = 5'd2;

  // ---------------------------------------------------------------------------
  // Instruction formats of the expansion
  // ---------------------------------------------------------------------------
  function automatic insn_t enc_r(logic [6:0] f7, areg_t rs2, areg_t rs1, logic [2:0] f3, areg_t rd,
                                  opcode_e opc);
    return {f7, rs2, rs1, f3, rd, opc};
  endfunction

  function automatic insn_t enc_i(logic [11:0] imm, areg_t rs1, logic [2:0] f3, areg_t rd,
                                  opcode_e opc);
    return {imm, rs1, f3, rd, opc};
  endfunction

  function automatic insn_t enc_s(logic [11:0] imm, areg_t rs2, areg_t rs1, logic [2:0] f3,
                                  opcode_e opc);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], opc};
  endfunction

  // Branch offset bits 12:1
  function automatic insn_t enc_b(logic [12:1] imm, areg_t rs1, logic [2:0] f3);
    return {imm[12], imm[10:5], X0, rs1, f3, imm[4:1], imm[11], OPC_BRANCH};
  endfunction

  // Jump offset bits 20:1
  function automatic insn_t enc_j(logic [20:1] imm, areg_t rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, OPC_JAL};
  endfunction

  // ---------------------------------------------------------------------------
  // Fields of the parcel
  // ---------------------------------------------------------------------------
  logic [2:0] funct3;
  logic [1:0] quadrant;
  areg_t rd_full;  // bits 11:7 (rd, rs1/rd)
  areg_t rs2_full;  // bits 6:2
  areg_t rd_prime;  // bits 4:2 + 8 (rd', rs2')
  areg_t rs1_prime;  // bits 9:7 + 8 (rs1', rd')
  logic [5:0] imm6;  // imm[5] in bit 12, imm[4:0] in bits 6:2 (also shamt)
  logic [11:0] imm6_sext;
  logic [9:0] addi4spn_imm;
  logic [6:0] lw_imm;
  logic [7:0] ld_imm;
  logic [9:0] addi16sp_imm;
  logic [11:1] j_off;
  logic [8:1] b_off;
  logic [7:0] lwsp_imm;
  logic [8:0] ldsp_imm;
  logic [7:0] swsp_imm;
  logic [8:0] sdsp_imm;

  always_comb begin : p_fields
    funct3 = parcel_i[15:13];
    quadrant = parcel_i[1:0];
    rd_full = parcel_i[11:7];
    rs2_full = parcel_i[6:2];
    rd_prime = {2'b01, parcel_i[4:2]};
    rs1_prime = {2'b01, parcel_i[9:7]};
    imm6 = {parcel_i[12], parcel_i[6:2]};
    imm6_sext = {{6{parcel_i[12]}}, imm6};
    addi4spn_imm = {parcel_i[10:7], parcel_i[12:11], parcel_i[5], parcel_i[6], 2'b00};
    lw_imm = {parcel_i[5], parcel_i[12:10], parcel_i[6], 2'b00};
    ld_imm = {parcel_i[6:5], parcel_i[12:10], 3'b000};
    addi16sp_imm = {
      parcel_i[12], parcel_i[4:3], parcel_i[5], parcel_i[2], parcel_i[6], 4'b0000
    };
    j_off = {
      parcel_i[12],
      parcel_i[8],
      parcel_i[10:9],
      parcel_i[6],
      parcel_i[7],
      parcel_i[2],
      parcel_i[11],
      parcel_i[5:3]
    };
    b_off = {parcel_i[12], parcel_i[6:5], parcel_i[2], parcel_i[11:10], parcel_i[4:3]};
    lwsp_imm = {parcel_i[3:2], parcel_i[12], parcel_i[6:4], 2'b00};
    ldsp_imm = {parcel_i[4:2], parcel_i[12], parcel_i[6:5], 3'b000};
    swsp_imm = {parcel_i[8:7], parcel_i[12:9], 2'b00};
    sdsp_imm = {parcel_i[9:7], parcel_i[12:10], 3'b000};
  end

  // ---------------------------------------------------------------------------
  // Quadrant 0: stack-pointer add, register-based loads and stores
  // ---------------------------------------------------------------------------
  insn_t q0_insn;
  logic q0_reserved;

  always_comb begin : p_quadrant0
    q0_insn = '0;
    q0_reserved = 1'b0;
    case (funct3)
      3'b000: begin  // C.ADDI4SPN
        q0_insn = enc_i({2'b00, addi4spn_imm}, X2, 3'b000, rd_prime, OPC_OP_IMM);
        q0_reserved = (addi4spn_imm == '0);
      end
      3'b001: q0_insn = enc_i({4'b0, ld_imm}, rs1_prime, 3'b011, rd_prime, OPC_LOAD_FP);  // C.FLD
      3'b010: q0_insn = enc_i({5'b0, lw_imm}, rs1_prime, 3'b010, rd_prime, OPC_LOAD);
      3'b011: q0_insn = enc_i({4'b0, ld_imm}, rs1_prime, 3'b011, rd_prime, OPC_LOAD);
      3'b101: q0_insn = enc_s({4'b0, ld_imm}, rd_prime, rs1_prime, 3'b011, OPC_STORE_FP);  // C.FSD
      3'b110: q0_insn = enc_s({5'b0, lw_imm}, rd_prime, rs1_prime, 3'b010, OPC_STORE);
      3'b111: q0_insn = enc_s({4'b0, ld_imm}, rd_prime, rs1_prime, 3'b011, OPC_STORE);
      // funct3 = 100
      default: q0_reserved = 1'b1;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Quadrant 1: immediates, constants, arithmetic, jumps and branches
  // ---------------------------------------------------------------------------
  insn_t q1_insn;
  logic q1_reserved;
  insn_t q1_misc_insn;
  logic q1_misc_reserved;
  logic [2:0] ca_sel;  // CA format: bit 12 and bits 6:5

  assign ca_sel = {parcel_i[12], parcel_i[6:5]};

  // funct3 = 100: shifts, C.ANDI and the register-register forms (CA format)
  always_comb begin : p_quadrant1_misc
    q1_misc_insn = '0;
    q1_misc_reserved = 1'b0;
    case (parcel_i[11:10])
      2'b00: q1_misc_insn = enc_i({6'b000000, imm6}, rs1_prime, 3'b101, rs1_prime, OPC_OP_IMM);
      2'b01: q1_misc_insn = enc_i({6'b010000, imm6}, rs1_prime, 3'b101, rs1_prime, OPC_OP_IMM);
      2'b10: q1_misc_insn = enc_i(imm6_sext, rs1_prime, 3'b111, rs1_prime, OPC_OP_IMM);
      default: begin
        case (ca_sel)
          3'b000: q1_misc_insn = enc_r(7'b0100000, rd_prime, rs1_prime, 3'b000, rs1_prime, OPC_OP);
          3'b001: q1_misc_insn = enc_r(7'b0000000, rd_prime, rs1_prime, 3'b100, rs1_prime, OPC_OP);
          3'b010: q1_misc_insn = enc_r(7'b0000000, rd_prime, rs1_prime, 3'b110, rs1_prime, OPC_OP);
          3'b011: q1_misc_insn = enc_r(7'b0000000, rd_prime, rs1_prime, 3'b111, rs1_prime, OPC_OP);
          3'b100:
          q1_misc_insn = enc_r(7'b0100000, rd_prime, rs1_prime, 3'b000, rs1_prime, OPC_OP32);
          3'b101:
          q1_misc_insn = enc_r(7'b0000000, rd_prime, rs1_prime, 3'b000, rs1_prime, OPC_OP32);
          default: q1_misc_reserved = 1'b1;
        endcase
      end
    endcase
  end

  always_comb begin : p_quadrant1
    q1_insn = '0;
    q1_reserved = 1'b0;
    case (funct3)
      3'b000: q1_insn = enc_i(imm6_sext, rd_full, 3'b000, rd_full, OPC_OP_IMM);  // C.ADDI
      3'b001: begin  // C.ADDIW
        q1_insn = enc_i(imm6_sext, rd_full, 3'b000, rd_full, OPC_OP_IMM32);
        q1_reserved = (rd_full == X0);
      end
      3'b010: q1_insn = enc_i(imm6_sext, X0, 3'b000, rd_full, OPC_OP_IMM);  // C.LI
      3'b011: begin
        if (rd_full == X2) begin  // C.ADDI16SP
          q1_insn = enc_i({{2{addi16sp_imm[9]}}, addi16sp_imm}, X2, 3'b000, X2, OPC_OP_IMM);
        end else begin  // C.LUI
          q1_insn = {{14{imm6[5]}}, imm6, rd_full, OPC_LUI};
        end
        q1_reserved = (imm6 == '0);
      end
      3'b100: begin
        q1_insn = q1_misc_insn;
        q1_reserved = q1_misc_reserved;
      end
      3'b101: q1_insn = enc_j({{9{j_off[11]}}, j_off}, X0);  // C.J
      3'b110: q1_insn = enc_b({{4{b_off[8]}}, b_off}, rs1_prime, 3'b000);  // C.BEQZ
      default: q1_insn = enc_b({{4{b_off[8]}}, b_off}, rs1_prime, 3'b001);  // C.BNEZ
    endcase
  end

  // ---------------------------------------------------------------------------
  // Quadrant 2: shift, stack-pointer loads and stores, jumps, moves, add, ebreak
  // ---------------------------------------------------------------------------
  insn_t q2_insn;
  logic q2_reserved;

  always_comb begin : p_quadrant2
    q2_insn = '0;
    q2_reserved = 1'b0;
    case (funct3)
      3'b000: q2_insn = enc_i({6'b000000, imm6}, rd_full, 3'b001, rd_full, OPC_OP_IMM);
      3'b001: q2_insn = enc_i({3'b0, ldsp_imm}, X2, 3'b011, rd_full, OPC_LOAD_FP);  // C.FLDSP
      3'b010: begin  // C.LWSP
        q2_insn = enc_i({4'b0, lwsp_imm}, X2, 3'b010, rd_full, OPC_LOAD);
        q2_reserved = (rd_full == X0);
      end
      3'b011: begin  // C.LDSP
        q2_insn = enc_i({3'b0, ldsp_imm}, X2, 3'b011, rd_full, OPC_LOAD);
        q2_reserved = (rd_full == X0);
      end
      3'b100: begin
        if (!parcel_i[12]) begin
          if (rs2_full == X0) begin  // C.JR
            q2_insn = enc_i(12'd0, rd_full, 3'b000, X0, OPC_JALR);
            q2_reserved = (rd_full == X0);
          end else begin  // C.MV
            q2_insn = enc_r(7'b0000000, rs2_full, X0, 3'b000, rd_full, OPC_OP);
          end
        end else if (rs2_full == X0) begin
          if (rd_full == X0) begin  // C.EBREAK
            q2_insn = INSN_EBREAK;
          end else begin  // C.JALR
            q2_insn = enc_i(12'd0, rd_full, 3'b000, X1, OPC_JALR);
          end
        end else begin  // C.ADD
          q2_insn = enc_r(7'b0000000, rs2_full, rd_full, 3'b000, rd_full, OPC_OP);
        end
      end
      3'b101: q2_insn = enc_s({3'b0, sdsp_imm}, rs2_full, X2, 3'b011, OPC_STORE_FP);  // C.FSDSP
      3'b110: q2_insn = enc_s({4'b0, swsp_imm}, rs2_full, X2, 3'b010, OPC_STORE);
      default: q2_insn = enc_s({3'b0, sdsp_imm}, rs2_full, X2, 3'b011, OPC_STORE);  // C.SDSP
    endcase
  end

  // ---------------------------------------------------------------------------
  // Quadrant select
  // ---------------------------------------------------------------------------
  always_comb begin : p_select
    case (quadrant)
      RVC_Q0: begin
        insn_o = q0_reserved ? '0 : q0_insn;
        reserved_o = q0_reserved;
      end
      RVC_Q1: begin
        insn_o = q1_reserved ? '0 : q1_insn;
        reserved_o = q1_reserved;
      end
      RVC_Q2: begin
        insn_o = q2_reserved ? '0 : q2_insn;
        reserved_o = q2_reserved;
      end
      default: begin  // not a compressed parcel
        insn_o = '0;
        reserved_o = 1'b1;
      end
    endcase
  end

endmodule
