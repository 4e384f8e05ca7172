// wh_model_rvc: expansion of RV64C 16-bit instructions into their 32-bit
// equivalents, after the RVC chapter of the unprivileged specification.
// expand() returns 0 for a reserved or unsupported encoding: the all-zero parcel,
// C.ADDI4SPN with nzuimm = 0, C.ADDIW with rd = x0, C.ADDI16SP and C.LUI with a
// zero immediate, C.LWSP/C.LDSP with rd = x0, C.JR with rs1 = x0, the reserved
// C.SUBW/C.ADDW neighbours and quadrant 0 funct3 = 100. The RV64C floating-point forms
// C.FLD, C.FSD, C.FLDSP and C.FSDSP expand to FLD and FSD (C.FLDSP with rd = f0 is
// legal); whether F and D are enabled (mstatus.FS) is checked at execution. HINT encodings expand to the instruction they are encoded
// as (for example C.LI x0 to addi x0, x0, imm), which changes no state.
class wh_model_rvc;
  localparam bit [6:0] OPC_LOAD = 7'h03;
  localparam bit [6:0] OPC_LOAD_FP = 7'h07;
  localparam bit [6:0] OPC_STORE_FP = 7'h27;
  localparam bit [6:0] OPC_OP_IMM = 7'h13;
  localparam bit [6:0] OPC_OP_IMM_32 = 7'h1B;
  localparam bit [6:0] OPC_STORE = 7'h23;
  localparam bit [6:0] OPC_OP = 7'h33;
  localparam bit [6:0] OPC_LUI = 7'h37;
  localparam bit [6:0] OPC_OP_32 = 7'h3B;
  localparam bit [6:0] OPC_BRANCH = 7'h63;
  localparam bit [6:0] OPC_JALR = 7'h67;
  localparam bit [6:0] OPC_JAL = 7'h6F;
  localparam bit [31:0] INSN_EBREAK = 32'h0010_0073;

  static function bit [31:0] enc_r(bit [6:0] f7, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3,
                                   bit [4:0] rd, bit [6:0] opc);
    return {f7, rs2, rs1, f3, rd, opc};
  endfunction

  static function bit [31:0] enc_i(bit [11:0] imm, bit [4:0] rs1, bit [2:0] f3, bit [4:0] rd,
                                   bit [6:0] opc);
    return {imm, rs1, f3, rd, opc};
  endfunction

  static function bit [31:0] enc_s(bit [11:0] imm, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3,
                                   bit [6:0] opc = OPC_STORE);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], opc};
  endfunction

  // Branch offset bits 12:1 (bit 0 is always zero).
  static function bit [31:0] enc_b(bit [12:1] imm, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3);
    return {imm[12], imm[10:5], rs2, rs1, f3, imm[4:1], imm[11], OPC_BRANCH};
  endfunction

  // Jump offset bits 20:1 (bit 0 is always zero).
  static function bit [31:0] enc_j(bit [20:1] imm, bit [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, OPC_JAL};
  endfunction

  // Expands parcel c into o. Returns 1 when c is a valid RV64C encoding.
  static function bit expand(bit [15:0] c, output bit [31:0] o);
    bit [4:0]  rd;
    bit [4:0]  rs2;
    bit [4:0]  rdp;
    bit [4:0]  rs1p;
    bit [2:0]  f3;
    bit [11:0] imm6;
    bit [5:0]  shamt;
    bit [9:0]  nzuimm;
    bit [9:0]  nzimm16;
    bit [11:1] offj;
    bit [8:1]  offb;
    rd = c[11:7];
    rs2 = c[6:2];
    rdp = {2'b01, c[4:2]};
    rs1p = {2'b01, c[9:7]};
    f3 = c[15:13];
    imm6 = {{6{c[12]}}, c[12], c[6:2]};
    shamt = {c[12], c[6:2]};
    o = '0;
    case (c[1:0])
      2'b00: begin
        case (f3)
          3'b000: begin  // C.ADDI4SPN
            nzuimm = {c[10:7], c[12:11], c[5], c[6], 2'b00};
            if (nzuimm == '0) return 1'b0;
            o = enc_i({2'b00, nzuimm}, 5'd2, 3'b000, rdp, OPC_OP_IMM);
          end
          3'b001: o = enc_i({4'd0, c[6:5], c[12:10], 3'b000}, rs1p, 3'b011, rdp, OPC_LOAD_FP);
          3'b010: o = enc_i({5'd0, c[5], c[12:10], c[6], 2'b00}, rs1p, 3'b010, rdp, OPC_LOAD);
          3'b011: o = enc_i({4'd0, c[6:5], c[12:10], 3'b000}, rs1p, 3'b011, rdp, OPC_LOAD);
          3'b101: begin  // C.FSD
            o = enc_s({4'd0, c[6:5], c[12:10], 3'b000}, rdp, rs1p, 3'b011, OPC_STORE_FP);
          end
          3'b110: o = enc_s({5'd0, c[5], c[12:10], c[6], 2'b00}, rdp, rs1p, 3'b010);
          3'b111: o = enc_s({4'd0, c[6:5], c[12:10], 3'b000}, rdp, rs1p, 3'b011);
          default: return 1'b0;  // reserved
        endcase
      end
      2'b01: begin
        case (f3)
          3'b000: o = enc_i(imm6, rd, 3'b000, rd, OPC_OP_IMM);  // C.ADDI, C.NOP
          3'b001: begin  // C.ADDIW
            if (rd == 5'd0) return 1'b0;
            o = enc_i(imm6, rd, 3'b000, rd, OPC_OP_IMM_32);
          end
          3'b010: o = enc_i(imm6, 5'd0, 3'b000, rd, OPC_OP_IMM);  // C.LI
          3'b011: begin
            if (rd == 5'd2) begin  // C.ADDI16SP
              nzimm16 = {c[12], c[4:3], c[5], c[2], c[6], 4'b0000};
              if (nzimm16 == '0) return 1'b0;
              o = enc_i({{2{nzimm16[9]}}, nzimm16}, 5'd2, 3'b000, 5'd2, OPC_OP_IMM);
            end else begin  // C.LUI
              if (shamt == '0) return 1'b0;
              o = {{14{c[12]}}, c[12], c[6:2], rd, OPC_LUI};
            end
          end
          3'b100: begin
            case (c[11:10])
              2'b00: o = enc_i({6'b000000, shamt}, rs1p, 3'b101, rs1p, OPC_OP_IMM);  // C.SRLI
              2'b01: o = enc_i({6'b010000, shamt}, rs1p, 3'b101, rs1p, OPC_OP_IMM);  // C.SRAI
              2'b10: o = enc_i(imm6, rs1p, 3'b111, rs1p, OPC_OP_IMM);  // C.ANDI
              default: begin
                if (!c[12]) begin
                  case (c[6:5])
                    2'b00: o = enc_r(7'h20, rdp, rs1p, 3'b000, rs1p, OPC_OP);  // C.SUB
                    2'b01: o = enc_r(7'h00, rdp, rs1p, 3'b100, rs1p, OPC_OP);  // C.XOR
                    2'b10: o = enc_r(7'h00, rdp, rs1p, 3'b110, rs1p, OPC_OP);  // C.OR
                    default: o = enc_r(7'h00, rdp, rs1p, 3'b111, rs1p, OPC_OP);  // C.AND
                  endcase
                end else begin
                  case (c[6:5])
                    2'b00: o = enc_r(7'h20, rdp, rs1p, 3'b000, rs1p, OPC_OP_32);  // C.SUBW
                    2'b01: o = enc_r(7'h00, rdp, rs1p, 3'b000, rs1p, OPC_OP_32);  // C.ADDW
                    default: return 1'b0;
                  endcase
                end
              end
            endcase
          end
          3'b101: begin  // C.J
            offj = {c[12], c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3]};
            o = enc_j({{9{offj[11]}}, offj}, 5'd0);
          end
          3'b110: begin  // C.BEQZ
            offb = {c[12], c[6:5], c[2], c[11:10], c[4:3]};
            o = enc_b({{4{offb[8]}}, offb}, 5'd0, rs1p, 3'b000);
          end
          default: begin  // C.BNEZ
            offb = {c[12], c[6:5], c[2], c[11:10], c[4:3]};
            o = enc_b({{4{offb[8]}}, offb}, 5'd0, rs1p, 3'b001);
          end
        endcase
      end
      2'b10: begin
        case (f3)
          3'b000: o = enc_i({6'b000000, shamt}, rd, 3'b001, rd, OPC_OP_IMM);  // C.SLLI
          3'b001: begin  // C.FLDSP
            o = enc_i({3'd0, c[4:2], c[12], c[6:5], 3'b000}, 5'd2, 3'b011, rd, OPC_LOAD_FP);
          end
          3'b010: begin  // C.LWSP
            if (rd == 5'd0) return 1'b0;
            o = enc_i({4'd0, c[3:2], c[12], c[6:4], 2'b00}, 5'd2, 3'b010, rd, OPC_LOAD);
          end
          3'b011: begin  // C.LDSP
            if (rd == 5'd0) return 1'b0;
            o = enc_i({3'd0, c[4:2], c[12], c[6:5], 3'b000}, 5'd2, 3'b011, rd, OPC_LOAD);
          end
          3'b100: begin
            if (!c[12]) begin
              if (rs2 == 5'd0) begin  // C.JR
                if (rd == 5'd0) return 1'b0;
                o = enc_i(12'd0, rd, 3'b000, 5'd0, OPC_JALR);
              end else begin  // C.MV
                o = enc_r(7'h00, rs2, 5'd0, 3'b000, rd, OPC_OP);
              end
            end else begin
              if (rs2 == 5'd0 && rd == 5'd0) begin  // C.EBREAK
                o = INSN_EBREAK;
              end else if (rs2 == 5'd0) begin  // C.JALR
                o = enc_i(12'd0, rd, 3'b000, 5'd1, OPC_JALR);
              end else begin  // C.ADD
                o = enc_r(7'h00, rs2, rd, 3'b000, rd, OPC_OP);
              end
            end
          end
          3'b110: o = enc_s({4'd0, c[8:7], c[12:9], 2'b00}, rs2, 5'd2, 3'b010);  // C.SWSP
          3'b101: begin  // C.FSDSP
            o = enc_s({3'd0, c[9:7], c[12:10], 3'b000}, rs2, 5'd2, 3'b011, OPC_STORE_FP);
          end
          3'b111: o = enc_s({3'd0, c[9:7], c[12:10], 3'b000}, rs2, 5'd2, 3'b011);  // C.SDSP
          default: return 1'b0;
        endcase
      end
      default: return 1'b0;  // not a 16-bit instruction
    endcase
    return 1'b1;
  endfunction
endclass
