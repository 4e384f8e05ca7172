// Unit test of the MOP path of wh_decode (detector, training, MOP pointer table) on
// random programs, against the cycle models of tb_mop_model_pkg.
//
// The bench plays the front end, rename and the scheduler. A random program of fetch
// blocks (16- and 32-bit instructions on few registers, so that dependences are dense;
// stores, loads, serializing instructions, jumps, branches, illegal encodings, and F and
// D instructions on FP registers with the same numbers as the integer ones) is
// walked along random paths: each block visit gets a new FTQ index, reads the MPT
// through wh_mpt_if in IF0/IF1 and delivers its instructions with the pointers read.
// Rename back-pressure, branch kills, flushes (some with fence.i), grouping disable
// periods and last-arriving-operand reports for recently transferred instructions are
// random. Directed blocks make FP pairs (with an R4 head too), FP pairs refused for their
// sources, and integer and FP registers of the same number between a head and its tail.
// Expected decoder outputs come from tb_decode_pkg, the detector, training and table
// behaviour from the models.
// Checks every cycle: the detector's decisions, the training write, the performance
// event pulses and the MPT read data. The test fails if any refusal rule (1 to 7), an
// FP pair, an offset of 1 or 7, a pair with ctrl = 1, a stale pointer, a queue drop, a
// harmful mark, an eviction or a read hit never happened.
module tb_decode_mop #(
  parameter int unsigned CONFIG = 0
);
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import tb_decode_pkg::*;
  import tb_mop_model_pkg::*;

  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);
  localparam int unsigned W = CFG.decode_width;
  localparam int unsigned RUN_CYCLES = 80000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned NUM_BLOCKS = 43;
  localparam int unsigned IBUF_SLOTS = 32;
  localparam int RULE2_BLK = 25;
  localparam int RULE5_BLK = 26;  // three blocks
  localparam int RULE4_BLK = 29;
  localparam int RULE1_BLK = 30;
  localparam int OFFSET7_BLK = 31;
  localparam int CHAIN_BLK = 32;
  localparam int CHAIN_LEN = 8;
  localparam int FP_PAIR_BLK = 40;
  localparam int FP_SRC_BLK = 41;
  localparam int CLASS_BLK = 42;
  localparam longint unsigned SEED = 64'h0A0B_0C0D_1234_5678;

  // Checkers


  logic clk;
  logic rst_n;
  int unsigned cycle;

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    tb_fail($sformatf("watchdog: not finished after %0d cycles", WATCHDOG_CYCLES));
  end

  // ---------------------------------------------------------------------------
  // Interfaces and the unit
  // ---------------------------------------------------------------------------
  wh_fetch_if #(.WIDTH(W)) fetch_if ();
  wh_decode_if #(.WIDTH(W)) decode_if ();
  wh_mpt_if mpt_if ();
  wh_mop_feedback_if fb_if ();
  wh_ftq_read_if #(.N(1)) ftq_if ();
  wh_flush_if flush_if ();
  wh_branch_if branch_if ();
  wh_csr_status_if csr_if ();
  wh_perf_if perf_if ();

  wh_decode #(
      .CFG(CFG)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .fetch_i     (fetch_if.decode),
      .decode_o    (decode_if.decode),
      .mpt_i       (mpt_if.mpt),
      .feedback_i  (fb_if.decode),
      .ftq_o       (ftq_if.reader),
      .flush_i     (flush_if.sink),
      .branch_i    (branch_if.sink),
      .csr_status_i(csr_if.sink),
      .perf_o      (perf_if.decode_src)
  );

  // FTQ: block address of each index
  logic [63:0] ftq_table[32];
  always_comb ftq_if.rd_block_pc[0] = ftq_table[ftq_if.rd_idx[0]];

  initial begin : p_static_inputs
    ftq_if.rd_next_pc = '0;
    flush_if.kind = FLUSH_REFETCH;
    flush_if.pc = '0;
    flush_if.icache_inval_done = 1'b1;
    branch_if.resolve = '0;
    branch_if.kill_resolve = '0;
    csr_if.priv = PRIV_M;
    csr_if.ld_st_priv = PRIV_M;
    csr_if.sum = 1'b0;
    csr_if.mxr = 1'b0;
    csr_if.satp = '0;
    // No debug trigger: the streams have no breakpoints
    csr_if.trig = '0;
  end

  // ---------------------------------------------------------------------------
  // Program
  // ---------------------------------------------------------------------------
  typedef struct {
    bit [31:0] insn;
    bit rvc;
    int pos;
    bit cfi;  // control transfer at the block's end that may be predicted taken
    bit always_taken;
  } p_insn_t;

  longint unsigned rng;
  bit [63:0] blk_base[NUM_BLOCKS];
  p_insn_t code[NUM_BLOCKS][$];
  int target_blk[NUM_BLOCKS];
  int target_pos[NUM_BLOCKS];

  localparam int REGS[5] = '{1, 2, 3, 8, 9};

  function automatic int rreg();
    if (rng_chance(rng, 4)) return 0;
    return REGS[rng_range(rng, 0, 4)];
  endfunction

  function automatic int rprime();
    return rng_chance(rng, 50) ? 8 : 9;
  endfunction

  // FP registers: the numbers of the integer ones, and f0 (a real register)
  function automatic int freg();
    if (rng_chance(rng, 10)) return 0;
    return REGS[rng_range(rng, 0, 4)];
  endfunction

  // F and D encodings (manual F and D chapters): OP-FP R type and the R4 forms
  localparam bit [6:0] O_OP_FP = 7'h53;

  function automatic bit [31:0] fp_r(int funct5, bit d, int rm, int rd, int rs1, int rs2);
    return asm_r(O_OP_FP, (funct5 << 2) | int'(d), rm, rd, rs1, rs2);
  endfunction

  function automatic bit [31:0] fp_r4(bit [6:0] opc, bit d, int rm, int rd, int rs1, int rs2,
                                      int rs3);
    return {5'(rs3), 1'b0, d, 5'(rs2), 5'(rs1), 3'(rm), 5'(rd), opc};
  endfunction

  // One random F or D instruction; rm is RNE or DYN (frm holds a valid mode)
  function automatic bit [31:0] gen_fp(bit rvc);
    bit d;
    int rm;
    d = rng_chance(rng, 50);
    rm = rng_chance(rng, 50) ? 0 : 7;
    case (rng_range(
        rng, 0, 9
    ))
      0, 1, 2: begin  // FADD, FSUB, FMUL
        return fp_r(int'(rng_range(rng, 0, 2)), d, rm, freg(), freg(), freg());
      end
      3, 4: begin  // FMADD, FMSUB, FNMSUB, FNMADD
        return
            fp_r4({2'b10, 2'(rng_range(rng, 0, 3)), 3'b011}, d, rm, freg(), freg(), freg(), freg());
      end
      5: begin  // not FMA: FDIV, FSGNJ, FEQ, FCVT.W, FCVT.S.W, FMV.X.W, FMV.W.X
        case (rng_range(
            rng, 0, 6
        ))
          0: return fp_r(5'b00011, d, rm, freg(), freg(), freg());
          1: return fp_r(5'b00100, d, 0, freg(), freg(), freg());
          2: return fp_r(5'b10100, d, 2, rreg(), freg(), freg());
          3: return fp_r(5'b11000, d, rm, rreg(), freg(), 0);
          4: return fp_r(5'b11010, d, rm, freg(), rreg(), 2);
          5: return fp_r(5'b11100, d, 0, rreg(), freg(), 0);
          default: return fp_r(5'b11110, d, 0, freg(), rreg(), 0);
        endcase
      end
      6, 7: begin  // FP loads: FLW, FLD, C.FLD, C.FLDSP
        if (rvc && rng_chance(rng, 50)) begin
          return 32'({3'b001, 3'b000, 3'(rprime() - 8), 2'b00, 3'(rprime() - 8), 2'b00});
        end
        if (rvc) return 32'({3'b001, 1'b0, 5'(freg()), 5'b00000, 2'b10});
        return asm_i(7'h07, d ? 3 : 2, freg(), rreg(), 8);
      end
      default: begin  // FP stores: FSW, FSD, C.FSD, C.FSDSP
        if (rvc && rng_chance(rng, 50)) begin
          return 32'({3'b101, 3'b000, 3'(rprime() - 8), 2'b00, 3'(rprime() - 8), 2'b00});
        end
        if (rvc) return 32'({3'b101, 6'b000000, 5'(freg()), 2'b10});
        return asm_s(d ? 3 : 2, rreg(), freg(), 0, 7'h27);
      end
    endcase
  endfunction

  // Compressed encodings used by the program (manual RVC listings)
  function automatic bit [15:0] c_ci(int f3, int rd, int imm6, int quadrant);
    return {3'(f3), 1'(imm6 >> 5), 5'(rd), 5'(imm6), 2'(quadrant)};
  endfunction

  function automatic bit [15:0] c_cr(bit f4, int rd, int rs2);
    return {3'b100, f4, 5'(rd), 5'(rs2), 2'b10};
  endfunction

  function automatic bit [15:0] c_ca(int f2, bit w, int rd, int rs2);
    return {3'b100, w, 2'b11, 3'(rd - 8), 2'(f2), 3'(rs2 - 8), 2'b01};
  endfunction

  // One random instruction; last = the block's last position (may be a transfer)
  function automatic p_insn_t gen_insn(bit allow32, bit last);
    p_insn_t p;
    int k;
    bit rvc;
    p.cfi = 0;
    p.always_taken = 0;
    rvc = !allow32 || rng_chance(rng, 40);
    k = int'(rng_range(rng, 0, 129));
    if (last && rng_chance(rng, 45)) k = 200;  // block-ending transfer
    if (k < 40) begin  // single-cycle ALU
      if (rvc) begin
        case (rng_range(
            rng, 0, 4
        ))
          0: p.insn = 32'(c_ci(0, rreg(), int'(rng_range(rng, 0, 63)), 1));  // c.addi
          1: p.insn = 32'(c_ci(2, rreg(), int'(rng_range(rng, 0, 63)), 1));  // c.li
          2: p.insn = 32'(c_cr(0, rreg(), REGS[rng_range(rng, 0, 4)]));  // c.mv
          3: p.insn = 32'(c_cr(1, rreg(), REGS[rng_range(rng, 0, 4)]));  // c.add
          default: p.insn = 32'(c_ca(int'(rng_range(rng, 0, 3)), 0, rprime(), rprime()));
        endcase
      end else begin
        case (rng_range(
            rng, 0, 5
        ))
          0: p.insn = asm_r(7'h33, 0, 0, rreg(), rreg(), rreg());  // add
          1: p.insn = asm_r(7'h33, 'h20, 0, rreg(), rreg(), rreg());  // sub
          2: p.insn = asm_i(7'h13, 0, rreg(), rreg(), int'(rng_range(rng, 0, 100)));  // addi
          3: p.insn = {20'(rng_next(rng)), 5'(rreg()), 7'h37};  // lui
          4: p.insn = {20'(rng_next(rng)), 5'(rreg()), 7'h17};  // auipc
          default: p.insn = asm_r(7'h3b, 0, 0, rreg(), rreg(), rreg());  // addw
        endcase
      end
    end else if (k < 52) begin  // store
      if (rvc) p.insn = 32'({3'b110, 3'b000, 3'(rprime() - 8), 2'b00, 3'(rprime() - 8), 2'b00});
      else p.insn = asm_s(3, rreg(), rreg(), 0);
    end else if (k < 64) begin  // load
      if (rvc) p.insn = 32'({3'b010, 3'b000, 3'(rprime() - 8), 2'b00, 3'(rprime() - 8), 2'b00});
      else p.insn = asm_i(7'h03, 3, rreg(), rreg(), 8);
    end else if (k < 76) begin  // conditional branch, not predicted taken
      if (rvc) p.insn = 32'({3'b110, 3'b000, 3'(rprime() - 8), 5'b00000, 2'b01});
      else p.insn = asm_b(int'(rng_range(rng, 0, 1)), rreg(), rreg(), 16);
    end else if (k < 81) begin  // multiply
      p.insn = asm_r(7'h33, 1, 0, rreg(), rreg(), rreg());
      rvc = 0;
    end else if (k < 85) begin  // serializing: CSR access, fence
      p.insn = rng_chance(rng, 50) ? asm_i(7'h73, 1, rreg(), rreg(), 'h340) : 32'h0ff0_000f;
      rvc = 0;
    end else if (k < 88) begin  // indirect jump in the middle of a block
      p.insn = asm_i(7'h67, 0, 0, rreg(), 0);
      rvc = 0;
    end else if (k < 90) begin  // illegal
      p.insn = rvc ? 32'h0000_0000 : 32'hffff_ffff;
    end else if (k < 100) begin  // more ALU heads with immediates
      p.insn = rvc ? 32'(c_ci(0, rreg(), 1, 1)) : asm_i(7'h13, 0, rreg(), rreg(), 1);
    end else if (k < 130) begin  // F and D
      p.insn = gen_fp(rvc);
    end else begin  // block-ending transfer
      p.cfi = 1;
      case (rng_range(
          rng, 0, 4
      ))
        0: p.insn = asm_b(0, rreg(), rreg(), -32);  // beq
        1: p.insn = rvc ? 32'h0000_a001 : asm_j(0, 64);  // c.j / jal
        2: p.insn = asm_i(7'h67, 0, 0, rreg(), 0);  // jalr
        default: p.insn = rvc ? 32'({3'b111, 3'b000, 3'(rprime() - 8), 5'b00000, 2'b01}) :
            asm_b(1, rreg(), rreg(), 8);
      endcase
      // Jumps are always predicted taken, conditional branches on half of the visits
      p.always_taken = (p.insn[1:0] == 2'b11) ? (p.insn[6:0] != 7'h63) : (p.insn[15:13] == 3'b101);
    end
    if (p.insn[1:0] == 2'b11) rvc = 0;
    else rvc = 1;
    p.rvc = rvc;
    return p;
  endfunction

  function automatic void build_program();
    int b;
    for (b = 0; b < NUM_BLOCKS; b++) begin
      bit [63:0] base;
      bit unique_base;
      // Spread over 8 KiB so that blocks share MPT sets; a few far apart (other tags)
      do begin
        base = 64'h8000_0000 + 64'(rng_range(rng, 0, 511)) * 16;
        if (rng_chance(rng, 10)) base += 64'h10_0000;
        unique_base = 1;
        for (int o = 0; o < b; o++) if (blk_base[o] == base) unique_base = 0;
      end while (!unique_base);
      blk_base[b] = base;
    end
    for (b = 0; b < NUM_BLOCKS; b++) begin
      int pos;
      pos = 0;
      while (pos < 8) begin
        p_insn_t p;
        // No instruction straddles into the next block
        do p = gen_insn(pos < 7, pos >= 4); while (pos == 7 && !p.rvc);
        p.pos = pos;
        code[b].push_back(p);
        pos += p.rvc ? 1 : 2;
        if (p.cfi) break;
      end
      // Random blocks jump to any block, the directed ones included
      target_blk[b] = int'(rng_range(rng, 0, NUM_BLOCKS - 1));
    end
    // Directed blocks. OFFSET7_BLK: a head at position 0 whose only consumer is at
    // position 7. CHAIN_BLK..: two-instruction visits (a head and a taken branch that is
    // its tail) jumping from one to the next, so that after an invalidation every visit
    // changes its entry and records close faster than the queue drains.
    // RULE1_BLK: the head's first consumer is a load; the next consumer also reads the
    // load's result (rule 1 refuses it).
    code[RULE1_BLK].delete();
    code[RULE1_BLK].push_back('{insn: 32'(c_ci(2, 9, 3, 1)), rvc: 1, pos: 0, cfi: 0,
                              always_taken: 0});
    code[RULE1_BLK].push_back('{insn: 32'({3'b010, 3'b000, 3'b001, 2'b00, 3'b000, 2'b00}), rvc: 1,
                              pos: 1, cfi: 0, always_taken: 0});
    code[RULE1_BLK].push_back('{insn: asm_r(7'h33, 0, 0, 11, 9, 8), rvc: 0, pos: 2, cfi: 0,
                              always_taken: 0});
    code[RULE1_BLK].push_back('{insn: asm_r(7'h33, 0, 0, 12, 11, 9), rvc: 0, pos: 4, cfi: 0,
                              always_taken: 0});
    code[RULE1_BLK].push_back('{insn: 32'(c_ci(0, 1, 1, 1)), rvc: 1, pos: 6, cfi: 0,
                              always_taken: 0});
    code[OFFSET7_BLK].delete();
    code[OFFSET7_BLK].push_back('{insn: 32'(c_ci(2, 20, 5, 1)), rvc: 1, pos: 0, cfi: 0,
                                always_taken: 0});
    for (int pos = 1; pos < 7; pos++) begin
      code[OFFSET7_BLK].push_back('{insn: 32'(c_ci(0, REGS[pos%3], 1, 1)), rvc: 1, pos: pos,
                                  cfi: 0, always_taken: 0});
    end
    code[OFFSET7_BLK].push_back('{insn: 32'(c_cr(1, 21, 20)), rvc: 1, pos: 7, cfi: 0,
                                always_taken: 0});
    for (int c = 0; c < CHAIN_LEN; c++) begin
      b = CHAIN_BLK + c;
      code[b].delete();
      code[b].push_back('{insn: 32'(c_ci(0, 8, 1, 1)), rvc: 1, pos: 5, cfi: 0, always_taken: 0
                        });
      code[b].push_back('{insn: 32'(c_ci(2, 8, 1, 1)), rvc: 1, pos: 6, cfi: 0, always_taken: 0
                        });
      code[b].push_back('{insn: 32'({3'b110, 3'b000, 3'b001, 5'b00000, 2'b01}), rvc: 1, pos: 7,
                        cfi: 1, always_taken: 0});
      target_blk[b] = CHAIN_BLK + (c + 1) % CHAIN_LEN;
    end
    // RULE5_BLK..+2: a head, two predicted-taken jumps, then its consumer
    for (int r = 0; r < 3; r++) code[RULE5_BLK+r].delete();
    code[RULE5_BLK].push_back('{insn: 32'(c_ci(2, 11, 1, 1)), rvc: 1, pos: 6, cfi: 0,
                              always_taken: 0});
    code[RULE5_BLK].push_back('{insn: 32'h0000_a001, rvc: 1, pos: 7, cfi: 1, always_taken: 1});
    code[RULE5_BLK+1].push_back('{insn: 32'h0000_a001, rvc: 1, pos: 7, cfi: 1, always_taken: 1
                                });
    code[RULE5_BLK+2].push_back('{insn: 32'(c_ci(0, 11, 1, 1)), rvc: 1, pos: 6, cfi: 0,
                                always_taken: 0});
    code[RULE5_BLK+2].push_back('{insn: 32'(c_ci(0, 1, 1, 1)), rvc: 1, pos: 7, cfi: 0,
                                always_taken: 0});
    target_blk[RULE5_BLK] = RULE5_BLK + 1;
    target_blk[RULE5_BLK+1] = RULE5_BLK + 2;
    // RULE2_BLK: a store and a later load between a head and its consumer
    code[RULE2_BLK].delete();
    code[RULE2_BLK].push_back('{insn: 32'(c_ci(2, 12, 1, 1)), rvc: 1, pos: 0, cfi: 0,
                              always_taken: 0});
    code[RULE2_BLK].push_back('{insn: 32'({3'b110, 3'b000, 3'b001, 2'b00, 3'b000, 2'b00}), rvc: 1,
                              pos: 1, cfi: 0, always_taken: 0});
    code[RULE2_BLK].push_back('{insn: 32'({3'b010, 3'b000, 3'b001, 2'b00, 3'b000, 2'b00}), rvc: 1,
                              pos: 2, cfi: 0, always_taken: 0});
    code[RULE2_BLK].push_back('{insn: 32'(c_ci(0, 12, 1, 1)), rvc: 1, pos: 3, cfi: 0,
                              always_taken: 0});
    // RULE4_BLK: an indirect jump (not predicted taken) between a head and its consumer
    code[RULE4_BLK].delete();
    code[RULE4_BLK].push_back('{insn: 32'(c_ci(2, 10, 1, 1)), rvc: 1, pos: 0, cfi: 0,
                              always_taken: 0});
    code[RULE4_BLK].push_back('{insn: 32'(c_cr(0, 1, 0)), rvc: 1, pos: 1, cfi: 0,
                              always_taken: 0});
    code[RULE4_BLK].push_back('{insn: 32'(c_ci(0, 10, 1, 1)), rvc: 1, pos: 2, cfi: 0,
                              always_taken: 0});
    // FP_PAIR_BLK: an FADD head with an FMUL tail reading one other register; an FMADD
    // head with an FMSUB tail (DYN rounding) whose three operands are the head's result
    code[FP_PAIR_BLK].delete();
    code[FP_PAIR_BLK].push_back('{insn: fp_r(0, 1, 0, 1, 2, 3), rvc: 0, pos: 0, cfi: 0,
                                always_taken: 0});
    code[FP_PAIR_BLK].push_back('{insn: fp_r(2, 1, 0, 4, 1, 5), rvc: 0, pos: 2, cfi: 0,
                                always_taken: 0});
    code[FP_PAIR_BLK].push_back('{insn: fp_r4(7'h43, 1, 0, 8, 2, 3, 9), rvc: 0, pos: 4, cfi: 0,
                                always_taken: 0});
    code[FP_PAIR_BLK].push_back('{insn: fp_r4(7'h47, 1, 7, 9, 8, 8, 8), rvc: 0, pos: 6, cfi: 0,
                                always_taken: 0});
    // FP_SRC_BLK: an FMADD head with an FMADD tail whose rs1 and rs2 are the head's result
    // and rs3 another register; an FADD head with an FMADD tail reading two other
    // registers (both refused for their sources)
    code[FP_SRC_BLK].delete();
    code[FP_SRC_BLK].push_back('{insn: fp_r4(7'h43, 1, 0, 1, 2, 3, 4), rvc: 0, pos: 0, cfi: 0,
                               always_taken: 0});
    code[FP_SRC_BLK].push_back('{insn: fp_r4(7'h43, 1, 0, 5, 1, 1, 6), rvc: 0, pos: 2, cfi: 0,
                               always_taken: 0});
    code[FP_SRC_BLK].push_back('{insn: fp_r(0, 0, 0, 7, 2, 3), rvc: 0, pos: 4, cfi: 0,
                               always_taken: 0});
    code[FP_SRC_BLK].push_back('{insn: fp_r4(7'h43, 0, 0, 8, 7, 9, 10), rvc: 0, pos: 6, cfi: 0,
                               always_taken: 0});
    // CLASS_BLK: c.li x9 and its consumer c.addi x9 with fadd.s f9 (writing f9) between;
    // an FP head fadd.d f8 followed by c.addi x8 (no consumer) and c.fsd f8 (its data)
    code[CLASS_BLK].delete();
    code[CLASS_BLK].push_back('{insn: 32'(c_ci(2, 9, 1, 1)), rvc: 1, pos: 0, cfi: 0,
                              always_taken: 0});
    code[CLASS_BLK].push_back('{insn: fp_r(0, 0, 0, 9, 9, 9), rvc: 0, pos: 1, cfi: 0,
                              always_taken: 0});
    code[CLASS_BLK].push_back('{insn: 32'(c_ci(0, 9, 1, 1)), rvc: 1, pos: 3, cfi: 0,
                              always_taken: 0});
    code[CLASS_BLK].push_back('{insn: fp_r(0, 1, 0, 8, 2, 3), rvc: 0, pos: 4, cfi: 0,
                              always_taken: 0});
    code[CLASS_BLK].push_back('{insn: 32'(c_ci(0, 8, 1, 1)), rvc: 1, pos: 6, cfi: 0,
                              always_taken: 0});
    code[CLASS_BLK].push_back('{insn: 32'({3'b101, 3'b000, 3'b001, 2'b00, 3'b000, 2'b00}), rvc: 1,
                              pos: 7, cfi: 0, always_taken: 0});
    // Targets: the start of an instruction of the target block
    for (b = 0; b < NUM_BLOCKS; b++) begin
      int t;
      t = target_blk[b];
      target_pos[b] = code[t][rng_range(rng, 0, code[t].size() - 1)].pos;
    end
    for (int c = 0; c < CHAIN_LEN; c++) target_pos[CHAIN_BLK+c] = 5;
    target_pos[RULE5_BLK] = 7;
    target_pos[RULE5_BLK+1] = 6;
  endfunction

  // ---------------------------------------------------------------------------
  // Front end: visits, MPT reads, instruction buffer
  // ---------------------------------------------------------------------------
  typedef struct {
    int blk;
    int pos;
    int ftq;
    bit taken;
    bit exc;
    int size;
  } visit_t;

  fetch_slot_t ibuf[$];
  int cur_blk;
  int cur_pos;
  int next_ftq;
  bit rd_pending;  // an MPT read was issued in the previous cycle
  bit rd_issue;  // an MPT read is issued in this cycle
  visit_t vis_pending;  // the visit of that read
  visit_t vis_issue;
  bit chain_taken[CHAIN_LEN];
  fetch_slot_t recent[$];  // recently transferred instructions (feedback sources)

  // Instructions of the visit that starts at (b, pos)
  function automatic int visit_size(int b, int pos);
    int n;
    n = 0;
    foreach (code[b][i]) if (code[b][i].pos >= pos) n++;
    return n;
  endfunction

  // The visit at (cur_blk, cur_pos) is fetched: its FTQ entry, its predicted exit and
  // the next visit are decided now, its pointers arrive with the MPT read
  function automatic visit_t start_visit();
    visit_t v;
    v.blk = cur_blk;
    v.pos = cur_pos;
    v.ftq = next_ftq;
    v.exc = rng_chance(rng, 1);
    v.size = v.exc ? 1 : visit_size(cur_blk, cur_pos);
    v.taken = 0;
    foreach (code[cur_blk][i]) begin
      if (code[cur_blk][i].pos >= cur_pos && code[cur_blk][i].cfi) begin
        if (cur_blk == CHAIN_BLK + CHAIN_LEN - 1) begin
          // The chain is left only by a redirect
          v.taken = 1;
        end else if (cur_blk >= CHAIN_BLK) begin
          // Chain blocks alternate their prediction, so that the pointer of the head at
          // position 6 changes its ctrl bit on every visit
          chain_taken[cur_blk-CHAIN_BLK] = !chain_taken[cur_blk-CHAIN_BLK];
          v.taken = chain_taken[cur_blk-CHAIN_BLK];
        end else begin
          v.taken = code[cur_blk][i].always_taken || rng_chance(rng, 50);
        end
      end
    end
    ftq_table[next_ftq] = blk_base[cur_blk];
    next_ftq = (next_ftq + 1) % int'(CFG.ftq_entries);
    if (v.taken) begin
      cur_blk = target_blk[v.blk];
      cur_pos = target_pos[v.blk];
    end else begin
      cur_blk = (v.blk + 1) % NUM_BLOCKS;
      cur_pos = 0;
    end
    return v;
  endfunction

  function automatic void deliver_visit(visit_t v, mop_ptr_t ptr[8]);
    foreach (code[v.blk][i]) begin
      fetch_slot_t s;
      p_insn_t p;
      p = code[v.blk][i];
      if (p.pos < v.pos) continue;
      s = '0;
      s.insn = p.insn;
      s.is_rvc = p.rvc;
      s.pc = blk_base[v.blk] + 64'(2 * p.pos);
      s.ftq_idx = ftq_idx_t'(v.ftq);
      s.ftq_offset = ftq_offset_t'(p.pos);
      s.mop_ptr = ptr[p.pos];
      s.pred_taken = p.cfi && v.taken;
      if (v.exc) begin
        s.insn = '0;
        s.is_rvc = 0;
        s.exc = '{valid: 1'b1, code: EXC_INSN_PAGE_FAULT, second_parcel: 1'b0};
        ibuf.push_back(s);
        break;
      end
      ibuf.push_back(s);
    end
  endfunction

  function automatic bit in_chain(bit [63:0] pc);
    for (int c = 0; c < CHAIN_LEN; c++) if (blk_base[CHAIN_BLK+c] == {pc[63:4], 4'b0}) return 1;
    return 0;
  endfunction

  function automatic void redirect();
    ibuf.delete();
    rd_pending = 0;
    cur_blk = int'(rng_range(rng, 0, NUM_BLOCKS - 1));
    cur_pos = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Models and the ID register model
  // ---------------------------------------------------------------------------
  tb_mop_detect_model detect_m;
  tb_mop_train_model train_m;
  tb_mpt_model mpt_m;
  fetch_slot_t pend[$];
  dec_uop_t pend_exp[$];
  int unsigned n_xfer;
  int unsigned n_fb;
  int unsigned disabled_cycles;
  int unsigned fences;
  int unsigned stall_left;

  function automatic string dec_str(wh_decode_pkg::mop_dec_t d);
    return $sformatf(
        "blk %h ftq %0d pos %0d old %b new %b refuse %0d",
        d.blk,
        d.ftq_idx,
        d.pos,
        d.old_ptr,
        d.new_ptr,
        d.refuse
    );
  endfunction

  function automatic string mdec_str(m_dec_t d);
    return $sformatf(
        "blk %h ftq %0d pos %0d old %b new %b refuse %0d",
        d.blk,
        d.ftq,
        d.pos,
        d.old_ptr,
        d.new_ptr,
        d.refuse
    );
  endfunction

  task automatic check_and_step();
    bit drop;
    bit brk;
    bit en;
    bit fence;
    m_insn_t xfer[$];
    m_dec_t dec_exp[$];
    bit wr_valid;
    m_wr_t wr;
    bit pulse[NUM_EV];
    mop_ptr_t rd_exp[8];
    bit [NUM_EV-1:0] perf_bits;
    drop = branch_if.kill.valid || flush_if.valid;
    en = csr_if.mwhctl.mop_group_en;
    brk = drop || !en;
    fence = flush_if.valid && flush_if.fence_i;
    // Transfer of the ID register to rename in this cycle
    if (!drop && pend.size() != 0 && decode_if.ready) begin
      foreach (pend[i]) begin
        if (decode_if.uop[i] !== pend_exp[i])
          tb_fail($sformatf("cycle %0d: uop %0d differs", cycle, i));
        if (en) xfer.push_back(attr_of(pend_exp[i], pend[i].pc[63:4]));
        recent.push_back(pend[i]);
        if (recent.size() > 32) void'(recent.pop_front());
        n_xfer++;
      end
    end
    // Detector decisions shown in this cycle
    detect_m.step(xfer, brk, dec_exp);
    for (int unsigned i = 0; i < W; i++) begin
      bit exp_valid;
      exp_valid = i < dec_exp.size();
      if (u_dut.u_detect.dec_valid_o[i] !== exp_valid) begin
        tb_fail($sformatf(
                "cycle %0d: decision valid %b, model has %0d",
                cycle,
                u_dut.u_detect.dec_valid_o,
                dec_exp.size()
                ));
      end
      if (exp_valid) begin
        wh_decode_pkg::mop_dec_t d;
        d = u_dut.u_detect.dec_o[i];
        if (d.blk !== dec_exp[i].blk || int'(d.ftq_idx) != dec_exp[i].ftq ||
            int'(d.pos) != dec_exp[i].pos || d.old_ptr !== dec_exp[i].old_ptr ||
            d.new_ptr !== dec_exp[i].new_ptr || int'(d.refuse) != dec_exp[i].refuse) begin
          $display("expected %s", mdec_str(dec_exp[i]));
          $display("got      %s", dec_str(d));
          tb_fail($sformatf("cycle %0d: decision %0d differs", cycle, i));
        end
      end
    end
    // Training write and events
    train_m.step(dec_exp, brk, fence || !en, wr_valid, wr, pulse);
    if (u_dut.u_train.wr_valid_o !== wr_valid) begin
      tb_fail($sformatf(
              "cycle %0d: training write valid %0b, model %0b",
              cycle,
              u_dut.u_train.wr_valid_o,
              wr_valid
              ));
    end
    if (wr_valid) begin
      wh_decode_pkg::mpt_wr_t dw;
      dw = u_dut.u_train.wr_o;
      if (dw.blk !== wr.blk || dw.any_valid !== wr.any_valid) begin
        tb_fail($sformatf(
                "cycle %0d: training write block %h/%0b, model %h/%0b",
                cycle,
                dw.blk,
                dw.any_valid,
                wr.blk,
                wr.any_valid
                ));
      end
      for (int p = 0; p < 8; p++) begin
        if (dw.ptr[p] !== wr.ptr[p]) begin
          tb_fail(
              $sformatf(
              "cycle %0d: training write pointer %0d %b, model %b", cycle, p, dw.ptr[p], wr.ptr[p]
              ));
        end
      end
    end
    perf_bits = {
      perf_if.decode.refuse_cycle,
      perf_if.decode.refuse_store_load,
      perf_if.decode.refuse_serializing,
      perf_if.decode.refuse_indirect,
      perf_if.decode.refuse_two_taken,
      perf_if.decode.refuse_harmful,
      perf_if.decode.refuse_fp_sources,
      perf_if.decode.mpt_pointer_stale
    };
    for (int e = 0; e < NUM_EV; e++) begin
      if (perf_bits[NUM_EV-1-e] !== pulse[e]) begin
        tb_fail(
            $sformatf(
            "cycle %0d: event %0d pulse %0b, model %0b", cycle, e, perf_bits[NUM_EV-1-e], pulse[e]
            ));
      end
    end
    // MPT
    mpt_m.step(en, fence, mpt_if.rd_valid, mpt_if.rd_vaddr, wr_valid, wr, fb_if.valid,
               ftq_table[fb_if.ftq_idx][63:4], int'(fb_if.ftq_offset), rd_exp);
    for (int p = 0; p < 8; p++) begin
      if (mpt_if.rd_ptr[p] !== rd_exp[p]) begin
        tb_fail(
            $sformatf(
            "cycle %0d: MPT read pointer %0d %b, model %b", cycle, p, mpt_if.rd_ptr[p], rd_exp[p]));
      end
    end
    // Front end: a read of the previous cycle returns its pointers now
    if (rd_pending && !drop) deliver_visit(vis_pending, rd_exp);
    rd_pending = rd_issue && !drop;
    vis_pending = vis_issue;
    // ID register model
    if (drop) begin
      pend.delete();
      pend_exp.delete();
      redirect();
      fences += int'(fence);
      return;
    end
    if (pend.size() != 0 && decode_if.ready) begin
      pend.delete();
      pend_exp.delete();
    end
    if (fetch_if.ready && fetch_if.valid[0]) begin
      for (int unsigned i = 0; i < W; i++) begin
        if (fetch_if.valid[i]) begin
          pend.push_back(fetch_if.slot[i]);
          pend_exp.push_back(expect_uop(fetch_if.slot[i], en, csr_if.fs, csr_if.frm));
          void'(ibuf.pop_front());
        end
      end
    end
    if (!en) disabled_cycles++;
  endtask

  task automatic drive();
    int unsigned n;
    // Instruction buffer to decode
    n = (ibuf.size() < W) ? ibuf.size() : W;
    if (rng_chance(rng, 15)) n = rng_range(rng, 0, n);
    for (int unsigned i = 0; i < W; i++) begin
      fetch_if.valid[i] = (i < n);
      fetch_if.slot[i] = (i < n) ? ibuf[i] : '0;
    end
    // MPT read for the next visit, one a cycle while the buffer has room
    rd_issue = (ibuf.size() + (rd_pending ? vis_pending.size : 0) + visit_size(cur_blk, cur_pos)
                <= IBUF_SLOTS);
    mpt_if.rd_valid = rd_issue;
    mpt_if.rd_vaddr = blk_base[cur_blk] + 64'(rng_range(rng, 0, 15));
    if (rd_issue) vis_issue = start_visit();
    // Rename: random back-pressure and stall periods of 24 cycles
    if (stall_left == 0 && rng_chance(rng, 2)) stall_left = 24;
    decode_if.ready = (stall_left == 0) && rng_chance(rng, 85);
    if (stall_left != 0) stall_left--;
    branch_if.kill = '0;
    branch_if.kill.valid = rng_chance(rng, 1);
    flush_if.valid = rng_chance(rng, 1) && rng_chance(rng, 50);
    flush_if.fence_i = flush_if.valid && rng_chance(rng, 25);
    // Grouping disabled for 40 cycles out of every 3000
    csr_if.mwhctl = '1;
    csr_if.mwhctl.mop_group_en = (cycle % 3000) >= 40;
    // Feedback for a recently transferred instruction
    // (an instruction that arrived with a valid pointer: a head of a formed pair)
    fb_if.valid = 1'b0;
    if ((recent.size() != 0) && rng_chance(rng, 2)) begin
      fetch_slot_t r;
      r = recent[rng_range(rng, 0, recent.size() - 1)];
      // (none for the chain, whose heads must stay pairable)
      fb_if.valid = r.mop_ptr.valid && !in_chain(r.pc);
      fb_if.ftq_idx = r.ftq_idx;
      fb_if.ftq_offset = r.ftq_offset;
      n_fb += int'(fb_if.valid);
    end
  endtask

  initial begin : p_main
    rng = SEED;
    build_table();
    build_program();
    detect_m = new(W);
    train_m = new();
    mpt_m = new(CFG.mpt_entries, CFG.mpt_ways);
    mpt_m.reset();
    foreach (ftq_table[i]) ftq_table[i] = '0;
    cycle = 0;
    next_ftq = 0;
    cur_blk = 0;
    cur_pos = 0;
    rd_pending = 0;
    stall_left = 0;
    foreach (chain_taken[i]) chain_taken[i] = 0;
    fetch_if.valid = '0;
    fetch_if.slot = '0;
    decode_if.ready = 1'b0;
    mpt_if.rd_valid = 1'b0;
    mpt_if.rd_vaddr = '0;
    fb_if.valid = 1'b0;
    fb_if.ftq_idx = '0;
    fb_if.ftq_offset = '0;
    branch_if.kill = '0;
    flush_if.valid = 1'b0;
    flush_if.fence_i = 1'b0;
    csr_if.mwhctl = '1;
    csr_if.fs = FS_DIRTY;
    csr_if.frm = 3'd0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (RUN_CYCLES) begin
      drive();
      @(posedge clk);
      check_and_step();
      cycle++;
      @(negedge clk);
    end
    $display("tb_decode_mop: W=%0d, %0d cycles, %0d instructions transferred, %0d pairs", W, cycle,
             n_xfer, detect_m.pairs);
    $display("  refusals: cycle %0d, store-load %0d, serializing %0d, indirect %0d,",
             detect_m.refusals[1], detect_m.refusals[2], detect_m.refusals[3],
             detect_m.refusals[4]);
    $display("    two taken %0d, harmful %0d, FP sources %0d; FP pairs %0d", detect_m.refusals[5],
             detect_m.refusals[6], detect_m.refusals[7], detect_m.fp_pairs);
    $display("  offsets 1..7: %0d %0d %0d %0d %0d %0d %0d, ctrl pairs %0d, window max %0d",
             detect_m.offset_seen[1], detect_m.offset_seen[2], detect_m.offset_seen[3],
             detect_m.offset_seen[4], detect_m.offset_seen[5], detect_m.offset_seen[6],
             detect_m.offset_seen[7], detect_m.ctrl_pairs, detect_m.max_window);
    $display("  writes pushed %0d, dropped %0d, unchanged records %0d, stale %0d",
             train_m.writes_pushed, train_m.writes_dropped, train_m.records_unchanged,
             train_m.events[EV_STALE]);
    $display("  MPT: allocations %0d, evictions %0d, hit writes %0d, marks %0d, read hits %0d,",
             mpt_m.allocations, mpt_m.evictions, mpt_m.hit_writes, mpt_m.marks, mpt_m.read_hits);
    $display("    fence.i %0d, reports %0d", fences, n_fb);
    for (int r = 1; r <= 7; r++) begin
      if (detect_m.refusals[r] == 0) tb_fail($sformatf("refusal rule %0d never seen", r));
    end
    if (detect_m.fp_pairs == 0) tb_fail("no FP pair");
    if (detect_m.offset_seen[1] == 0 || detect_m.offset_seen[7] == 0)
      tb_fail("offset 1 or 7 never paired");
    if (detect_m.ctrl_pairs == 0) tb_fail("no pair with ctrl = 1");
    if (train_m.events[EV_STALE] == 0) tb_fail("no stale pointer");
    // With W = 2 a cycle closes two records only when two one-instruction visits meet,
    // so a full queue is required only of the 4-wide configuration
    if (W == 4 && train_m.writes_dropped == 0) tb_fail("no training write dropped by a full queue");
    if (mpt_m.marks == 0 || mpt_m.evictions == 0 || mpt_m.read_hits == 0) begin
      tb_fail("no harmful mark, eviction or read hit");
    end
    if (fences == 0 || disabled_cycles == 0) tb_fail("no fence.i or grouping-disabled period");
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
