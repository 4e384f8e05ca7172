// wh_rob_store: entry storage of the ROB and the commit window read.
//
// Function: entry i lives in bank i mod W, row i / W. Static fields (rob_static_t) are in W
//   wh_ram_1r1w banks of N/W words: dispatch writes W consecutive entries (one per bank),
//   the commit window reads W consecutive entries (one per bank). Dynamic flags (done,
//   exc, exc_code, ov, fflags) are flops written by dispatch and by the completion sources
//   (fflags only by the FP sources). fp_insn is decoded here from the dispatched entry.
// Latency: the bank rows of the next window are chosen in the commit cycle from the retire
//   mask (a retiring slot's bank reads its next row, the others re-read theirs), so the
//   window of cycle c+1 comes from registers. A bank write to the row being read in the
//   same cycle is bypassed from a register in the next cycle (the RAM returns old data).
//   Flags written in cycle w are seen by the window in w+1.
// Handshakes: none. Window slot j is entry head + j (rotation by the head's low bits).
module wh_rob_store
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_rob_pkg::*;
#(
  parameter int unsigned N = 128,
  parameter int unsigned W = 4,
  parameter int unsigned NUM_SRC = 10,
  // Derived, not to be overridden
  localparam int unsigned LW = $clog2(W),
  localparam int unsigned R = N / W,
  localparam int unsigned RB = $clog2(R)
) (
  input  logic                  clk,
  input  logic                  rst_n,
  // Allocation (DS): slot s writes entry alloc_idx[s] when alloc_we[s]
  input  logic        [W-1:0]   alloc_we,
  input  rob_idx_t    [W-1:0]   alloc_idx,
  input  rob_entry_t  [W-1:0]   alloc_entry,
  // Completions (WB)
  input  complete_t             comp           [NUM_SRC],
  input  logic                  comp_head_src  [NUM_SRC],  // source performs at the head
  input  logic                  comp_fp_src    [NUM_SRC],  // source reports FP flags
  // Window control: current head low bits, retire mask of this cycle, flush reset
  input  logic        [LW-1:0]  head_low,
  input  logic        [W-1:0]   retire,
  input  logic                  rows_reset,
  // Window of this cycle, slot order
  output rob_static_t [W-1:0]   win_static,
  output rob_flags_t  [W-1:0]   win_flags
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (W < 2 || (W & (W - 1)) != 0) begin : g_check_w
    $fatal(1, "wh_rob_store: W must be a power of two, at least 2");
  end
  if (N % W != 0 || R < 2) begin : g_check_n
    $fatal(1, "wh_rob_store: N must be a multiple of W with at least 2 rows");
  end

  typedef logic [RB-1:0] row_t;

  // Row after r, wrapping at R
  function automatic row_t row_inc(row_t r);
    return (r == row_t'(R - 1)) ? '0 : r + row_t'(1);
  endfunction

  // ---------------------------------------------------------------------------
  // Bank write: each bank takes the one allocation slot that maps to it
  // ---------------------------------------------------------------------------
  rob_static_t [W-1:0] slot_static;
  logic        [W-1:0] slot_fp_store;
  logic        [W-1:0] bank_we;
  row_t        [W-1:0] bank_wrow;
  rob_static_t [W-1:0] bank_wdata;
  (* unused *) logic [W-1:0] unused_alloc_fields;

  // F and D instructions for the retirement count: every FP functional-unit class, loads
  // with an FP destination, and stores encoded as FSW / FSD (STORE-FP opcode) or C.FSD /
  // C.FSDSP (funct3 101 in quadrant 0 or 2; insn holds an RVC parcel zero-extended).
  // An FP store has no FP register in its entry, so its encoding is the only mark of it.
  always_comb begin
    for (int unsigned s = 0; s < W; s++) begin
      if (alloc_entry[s].is_rvc) begin
        slot_fp_store[s] = alloc_entry[s].insn[15:13] == 3'b101 && !alloc_entry[s].insn[0];
      end else begin
        slot_fp_store[s] = alloc_entry[s].insn[6:0] == OPC_STORE_FP;
      end
    end
  end

  // The fields commit needs; branch tag and checkpoint flag are not used by the ROB (a
  // kill names the branch by its ROB index)
  always_comb begin
    for (int unsigned s = 0; s < W; s++) begin
      slot_static[s].ftq_idx = alloc_entry[s].ftq_idx;
      slot_static[s].ftq_offset = alloc_entry[s].ftq_offset;
      slot_static[s].insn = alloc_entry[s].insn;
      slot_static[s].is_rvc = alloc_entry[s].is_rvc;
      slot_static[s].fu = alloc_entry[s].fu;
      slot_static[s].op = alloc_entry[s].op;
      slot_static[s].rd = alloc_entry[s].rd;
      slot_static[s].rd_valid = alloc_entry[s].rd_valid;
      slot_static[s].rd_fp = alloc_entry[s].rd_fp;
      slot_static[s].fp_dirty = alloc_entry[s].fp_dirty;
      slot_static[s].fp_insn =
          alloc_entry[s].fu inside {FU_FMA, FU_FDIV, FU_FMISC, FU_FCVT} ||
          (alloc_entry[s].fu == FU_LOAD && alloc_entry[s].rd_fp) ||
          (alloc_entry[s].fu == FU_STORE && slot_fp_store[s]);
      slot_static[s].pdst = alloc_entry[s].pdst;
      slot_static[s].stale_pdst = alloc_entry[s].stale_pdst;
      slot_static[s].serialize = alloc_entry[s].serialize;
      slot_static[s].is_load = alloc_entry[s].is_load;
      slot_static[s].is_store = alloc_entry[s].is_store;
      slot_static[s].lq_idx = alloc_entry[s].lq_idx;
      slot_static[s].sq_idx = alloc_entry[s].sq_idx;
      slot_static[s].exc = alloc_entry[s].exc;
      slot_static[s].pair_head = alloc_entry[s].pair_head;
      slot_static[s].pair_tail = alloc_entry[s].pair_tail;
      slot_static[s].trig = alloc_entry[s].trig;
      unused_alloc_fields[s] = ^{alloc_entry[s].is_branch, alloc_entry[s].br_tag};
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < W; b++) begin
      bank_we[b] = 1'b0;
      bank_wrow[b] = '0;
      bank_wdata[b] = slot_static[0];
      for (int unsigned s = 0; s < W; s++) begin
        if (alloc_idx[s][LW-1:0] == LW'(b)) begin
          bank_we[b] = alloc_we[s];
          bank_wrow[b] = row_t'(alloc_idx[s] >> LW);
          bank_wdata[b] = slot_static[s];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank read rows: bank b holds window slot (b - head_low) mod W
  // ---------------------------------------------------------------------------
  row_t [W-1:0] row_q;
  row_t [W-1:0] rd_row;

  always_comb begin
    for (int unsigned b = 0; b < W; b++) begin
      logic [LW-1:0] slot;
      slot = LW'(b) - head_low;
      if (rows_reset) begin
        rd_row[b] = '0;
      end else if (retire[slot]) begin
        rd_row[b] = row_inc(row_q[b]);
      end else begin
        rd_row[b] = row_q[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_q <= '0;
    end else begin
      row_q <= rd_row;
    end
  end

  // ---------------------------------------------------------------------------
  // Static banks with read-during-write bypass
  // ---------------------------------------------------------------------------
  rob_static_t [W-1:0] bank_rdata;
  rob_static_t [W-1:0] byp_data_q;
  logic        [W-1:0] byp_q;
  rob_static_t [W-1:0] bank_out;

  for (genvar b = 0; b < W; b++) begin : g_bank
    wh_ram_1r1w #(
        .WIDTH($bits(rob_static_t)),
        .DEPTH(R)
    ) u_bank (
        .clk    (clk),
        .rd_en  (1'b1),
        .rd_addr(rd_row[b]),
        .rd_data(bank_rdata[b]),
        .wr_en  (bank_we[b]),
        .wr_addr(bank_wrow[b]),
        .wr_data(bank_wdata[b])
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        byp_q[b] <= 1'b0;
      end else begin
        byp_q[b] <= bank_we[b] && (bank_wrow[b] == rd_row[b]);
      end
    end

    // Datapath register: used only when byp_q is set
    always_ff @(posedge clk) begin
      if (bank_we[b]) begin
        byp_data_q[b] <= bank_wdata[b];
      end
    end

    assign bank_out[b] = byp_q[b] ? byp_data_q[b] : bank_rdata[b];
  end

  // ---------------------------------------------------------------------------
  // Dynamic flags
  // ---------------------------------------------------------------------------
  rob_flags_t [N-1:0] flags_q;
  rob_flags_t [N-1:0] flags_d;

  // Dispatch initializes the flags of its entries; completions then set them. An entry is
  // never allocated and completed in the same cycle (it completes after it executes).
  always_comb begin
    flags_d = flags_q;
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned c = 0; c < NUM_SRC; c++) begin
        if (comp[c].valid && comp[c].rob_idx == rob_idx_t'(i)) begin
          if (comp[c].exc_valid || !comp[c].is_io || comp_head_src[c]) begin
            flags_d[i].done = 1'b1;
          end
          if (comp[c].exc_valid) begin
            flags_d[i].exc = 1'b1;
            flags_d[i].exc_code = comp[c].exc_code;
          end
          if (comp[c].order_violation) begin
            flags_d[i].ov = 1'b1;
          end
          // An FP operation completes once; the OR also keeps every flag if a source
          // reported one entry twice
          if (comp_fp_src[c]) begin
            flags_d[i].fflags = flags_d[i].fflags | comp[c].fflags;
          end
        end
      end
      for (int unsigned s = 0; s < W; s++) begin
        if (alloc_we[s] && alloc_idx[s] == rob_idx_t'(i)) begin
          flags_d[i].done = alloc_entry[s].complete || alloc_entry[s].fu == FU_SYS ||
              alloc_entry[s].exc.valid;
          flags_d[i].exc = 1'b0;
          flags_d[i].exc_code = EXC_INSN_MISALIGNED;
          flags_d[i].ov = 1'b0;
          flags_d[i].fflags = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flags_q <= '0;
    end else begin
      flags_q <= flags_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Window: slot j is in bank (head_low + j) mod W
  // ---------------------------------------------------------------------------
  rob_flags_t [W-1:0] bank_flags;

  always_comb begin
    for (int unsigned b = 0; b < W; b++) begin
      bank_flags[b] = flags_q[{row_q[b], LW'(b)}];
    end
    for (int unsigned j = 0; j < W; j++) begin
      logic [LW-1:0] bank;
      bank = head_low + LW'(j);
      win_static[j] = bank_out[bank];
      win_flags[j] = bank_flags[bank];
    end
  end

endmodule
