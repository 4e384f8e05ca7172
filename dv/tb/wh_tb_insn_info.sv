// wh_tb_insn_info: the few properties of an instruction that the bench's coverage needs:
// its class, registers, and whether the macro-op scheme of the specification admits it
// as a pair head (single-cycle integer ALU instruction with a destination) or tail
// (single-cycle ALU instruction, store through its address base, conditional branch),
// and whether it is serializing for the pair detector. Decoded from the bits on the
// trace (RVC parcels included) from the unprivileged ISA's encoding tables.
class wh_tb_insn_info;
  typedef enum int {
    K_ALU,
    K_MULDIV,
    K_LOAD,
    K_STORE,
    K_BRANCH,
    K_JAL,
    K_JALR,
    K_CSR,
    K_SYSTEM,
    K_FENCE,
    K_FENCE_I,
    K_AMO,
    K_OTHER
  } kind_e;

  kind_e    kind;
  int       len;        // bytes: 2 or 4
  bit [4:0] rd;
  bit [4:0] rs1;
  bit [4:0] rs2;
  bit       reads_rs1;
  bit       reads_rs2;

  function new(bit [31:0] insn);
    decode(insn);
  endfunction

  function bit writes_rd();
    return rd != 5'd0 && kind inside {K_ALU, K_MULDIV, K_LOAD, K_JAL, K_JALR, K_CSR, K_AMO};
  endfunction

  function bit reads(bit [4:0] r);
    return r != 5'd0 && ((reads_rs1 && rs1 == r) || (reads_rs2 && rs2 == r));
  endfunction

  function bit is_head();
    return kind == K_ALU && rd != 5'd0;
  endfunction

  // The tail's link to head destination r: any source of an ALU op or a branch, the
  // address base of a store.
  function bit is_tail_of(bit [4:0] r);
    if (r == 5'd0) return 1'b0;
    case (kind)
      K_ALU, K_BRANCH: return reads(r);
      K_STORE: return reads_rs1 && rs1 == r;
      default: return 1'b0;
    endcase
  endfunction

  function bit is_serializing();
    return kind inside {K_CSR, K_SYSTEM, K_FENCE, K_FENCE_I, K_AMO};
  endfunction

  function bit is_indirect();
    return kind == K_JALR;
  endfunction

  protected function void set(kind_e k, bit [4:0] d, bit [4:0] s1, bit r1, bit [4:0] s2, bit r2);
    kind = k;
    rd = d;
    rs1 = s1;
    reads_rs1 = r1;
    rs2 = s2;
    reads_rs2 = r2;
  endfunction

  protected function void decode(bit [31:0] insn);
    set(K_OTHER, 5'd0, 5'd0, 1'b0, 5'd0, 1'b0);
    if (insn[1:0] != 2'b11) begin
      len = 2;
      decode_rvc(insn[15:0]);
    end else begin
      len = 4;
      decode_32(insn);
    end
  endfunction

  protected function void decode_32(bit [31:0] i);
    bit [4:0] d;
    bit [4:0] s1;
    bit [4:0] s2;
    d  = i[11:7];
    s1 = i[19:15];
    s2 = i[24:20];
    case (i[6:0])
      7'h33, 7'h3B: set(i[31:25] == 7'd1 ? K_MULDIV : K_ALU, d, s1, 1'b1, s2, 1'b1);
      7'h13, 7'h1B: set(K_ALU, d, s1, 1'b1, 5'd0, 1'b0);
      7'h37, 7'h17: set(K_ALU, d, 5'd0, 1'b0, 5'd0, 1'b0);
      7'h03: set(K_LOAD, d, s1, 1'b1, 5'd0, 1'b0);
      7'h23: set(K_STORE, 5'd0, s1, 1'b1, s2, 1'b1);
      7'h63: set(K_BRANCH, 5'd0, s1, 1'b1, s2, 1'b1);
      7'h6F: set(K_JAL, d, 5'd0, 1'b0, 5'd0, 1'b0);
      7'h67: set(K_JALR, d, s1, 1'b1, 5'd0, 1'b0);
      7'h73: begin
        if (i[14:12] != 3'd0) set(K_CSR, d, s1, !i[14], 5'd0, 1'b0);
        else set(K_SYSTEM, 5'd0, s1, 1'b0, s2, 1'b0);
      end
      7'h0F: set(i[14:12] == 3'd1 ? K_FENCE_I : K_FENCE, 5'd0, 5'd0, 1'b0, 5'd0, 1'b0);
      7'h2F: set(K_AMO, d, s1, 1'b1, s2, 1'b1);
      default: ;
    endcase
  endfunction

  protected function void decode_rvc(bit [15:0] c);
    bit [4:0] r;
    bit [4:0] r2;
    bit [4:0] rp;
    bit [4:0] r2p;
    r   = c[11:7];
    r2  = c[6:2];
    rp  = {2'b01, c[9:7]};
    r2p = {2'b01, c[4:2]};
    case ({
      c[1:0], c[15:13]
    })
      5'b00_000: set(K_ALU, r2p, 5'd2, 1'b1, 5'd0, 1'b0);  // c.addi4spn
      5'b00_010, 5'b00_011: set(K_LOAD, r2p, rp, 1'b1, 5'd0, 1'b0);  // c.lw, c.ld
      5'b00_110, 5'b00_111: set(K_STORE, 5'd0, rp, 1'b1, r2p, 1'b1);  // c.sw, c.sd
      5'b01_000, 5'b01_001: set(K_ALU, r, r, 1'b1, 5'd0, 1'b0);  // c.addi, c.addiw
      5'b01_010: set(K_ALU, r, 5'd0, 1'b0, 5'd0, 1'b0);  // c.li
      5'b01_011: begin
        if (r == 5'd2) set(K_ALU, r, r, 1'b1, 5'd0, 1'b0);  // c.addi16sp
        else set(K_ALU, r, 5'd0, 1'b0, 5'd0, 1'b0);  // c.lui
      end
      5'b01_100: begin
        if (c[11:10] == 2'b11) set(K_ALU, rp, rp, 1'b1, r2p, 1'b1);  // c.sub .. c.addw
        else set(K_ALU, rp, rp, 1'b1, 5'd0, 1'b0);  // c.srli, c.srai, c.andi
      end
      5'b01_101: set(K_JAL, 5'd0, 5'd0, 1'b0, 5'd0, 1'b0);  // c.j
      5'b01_110, 5'b01_111: set(K_BRANCH, 5'd0, rp, 1'b1, 5'd0, 1'b0);  // c.beqz, c.bnez
      5'b10_000: set(K_ALU, r, r, 1'b1, 5'd0, 1'b0);  // c.slli
      5'b10_010, 5'b10_011: set(K_LOAD, r, 5'd2, 1'b1, 5'd0, 1'b0);  // c.lwsp, c.ldsp
      5'b10_100: begin
        if (!c[12] && r2 == 5'd0) set(K_JALR, 5'd0, r, 1'b1, 5'd0, 1'b0);  // c.jr
        else if (!c[12]) set(K_ALU, r, 5'd0, 1'b0, r2, 1'b1);  // c.mv
        else if (r == 5'd0 && r2 == 5'd0) set(K_SYSTEM, 5'd0, 5'd0, 1'b0, 5'd0, 1'b0);
        else if (r2 == 5'd0) set(K_JALR, 5'd1, r, 1'b1, 5'd0, 1'b0);  // c.jalr
        else set(K_ALU, r, r, 1'b1, r2, 1'b1);  // c.add
      end
      5'b10_110, 5'b10_111: set(K_STORE, 5'd0, 5'd2, 1'b1, r2, 1'b1);  // c.swsp, c.sdsp
      default: ;
    endcase
  endfunction
endclass
