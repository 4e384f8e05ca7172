// wh_rename_freelist: circular free list of physical registers.
//
// Function: FL_DEPTH entries with a head (allocation) and a tail (release) pointer, each
//   with a wrap bit; the free count is tail - head. RN2 reads the W entries from the head
//   and takes as many as its group allocates. Retirement writes the stale registers at
//   the tail, in slot order, and advances the committed head by the same count. A
//   checkpoint keeps the head after its branch; a kill restores the head from it, a flush
//   from the committed head. Allocation and release are in program order, so the entries
//   between a restored head and the current head belong to removed instructions, and with
//   FL_DEPTH at least NP - 32 the tail never overwrites them. Reset: registers 32..NP-1.
// Latency: reads are combinational from the registers; a register released in cycle c
//   is counted free from c+1.
// Handshakes: the stage control allocates only when count covers the group.
module wh_rename_freelist #(
  parameter int unsigned NP = 128,
  parameter int unsigned W = 4,
  parameter int unsigned NC = 16,
  parameter int unsigned CW = 4,
  localparam int unsigned NFREE = NP - 32,
  localparam int unsigned FL_DEPTH = 1 << $clog2(NFREE),
  localparam int unsigned IDX_BITS = $clog2(FL_DEPTH),
  localparam int unsigned PTR_BITS = IDX_BITS + 1
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Allocation (RN2)
  output wh_core_pkg::preg_t [W-1:0] rd_preg,
  output logic [PTR_BITS-1:0] count,
  input logic alloc_en,
  input wh_rename_pkg::cnt_t alloc_n,
  // Checkpoint writes: head after slot ck_slot[e] (allocations up to and including it)
  input logic [NC-1:0] ck_we,
  input wh_rename_pkg::slot_t [NC-1:0] ck_slot,
  input wh_rename_pkg::cnt_t [W-1:0] alloc_upto,
  // Recovery
  input logic kill,
  input logic [wh_core_pkg::BR_TAG_BITS-1:0] kill_tag,
  input logic flush,
  // Retirement
  input wh_core_pkg::commit_slot_t [CW-1:0] commit
);

  import wh_core_pkg::*;
  import wh_rename_pkg::*;

  if (NP <= 32 + W || NP > wh_cfg_pkg::MAX_PHYS_REGS) begin : g_check_np
    $fatal(1, "wh_rename_freelist: NP out of range");
  end

  typedef logic [PTR_BITS-1:0] ptr_t;
  typedef logic [IDX_BITS-1:0] idx_t;

  preg_t [FL_DEPTH-1:0] fl_q;
  ptr_t head_q;
  ptr_t tail_q;
  ptr_t chead_q;
  ptr_t [NC-1:0] ck_head_q;

  assign count = tail_q - head_q;

  // ---------------------------------------------------------------------------
  // Reads from the head
  // ---------------------------------------------------------------------------
  always_comb begin : p_read
    for (int unsigned k = 0; k < W; k++) begin
      idx_t a;
      a = idx_t'(head_q) + idx_t'(k);
      rd_preg[k] = fl_q[a];
    end
  end

  // ---------------------------------------------------------------------------
  // Releases at retirement: compacted to the tail in slot order
  // ---------------------------------------------------------------------------
  logic [CW-1:0] rel_valid;
  cnt_t rel_n;
  logic [FL_DEPTH-1:0] fl_we;
  preg_t [FL_DEPTH-1:0] fl_wdata;

  always_comb begin : p_release
    cnt_t n;
    idx_t a;
    n = '0;
    a = '0;
    fl_we = '0;
    fl_wdata = fl_q;
    for (int unsigned s = 0; s < CW; s++) begin
      rel_valid[s] = commit[s].valid && commit[s].rd_valid;
      if (rel_valid[s]) begin
        a = idx_t'(tail_q) + idx_t'(n);
        for (int unsigned e = 0; e < FL_DEPTH; e++) begin
          if (a == idx_t'(e)) begin
            fl_we[e] = 1'b1;
            fl_wdata[e] = commit[s].stale_pdst;
          end
        end
        n++;
      end
    end
    rel_n = n;
  end

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------
  ptr_t head_d;
  ptr_t chead_d;
  ptr_t ck_head_sel;

  always_comb begin : p_pointers
    ck_head_sel = ck_head_q[0];
    for (int unsigned e = 0; e < NC; e++) begin
      if (kill_tag == BR_TAG_BITS'(e)) ck_head_sel = ck_head_q[e];
    end
    chead_d = chead_q + ptr_t'(rel_n);
    if (flush) head_d = chead_d;
    else if (kill) head_d = ck_head_sel;
    else if (alloc_en) head_d = head_q + ptr_t'(alloc_n);
    else head_d = head_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= ptr_t'(NFREE);
      chead_q <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_q + ptr_t'(rel_n);
      chead_q <= chead_d;
    end
  end

  // The list content is control state: reset to the registers that are free after reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < FL_DEPTH; e++) begin
        fl_q[e] <= (e < NFREE) ? preg_t'(32 + e) : '0;
      end
    end else begin
      for (int unsigned e = 0; e < FL_DEPTH; e++) begin
        if (fl_we[e]) fl_q[e] <= fl_wdata[e];
      end
    end
  end

  // Checkpoint heads (datapath, written before use)
  for (genvar e = 0; e < NC; e++) begin : g_ck_head
    ptr_t ck_d;
    always_comb begin
      ck_d = head_q;
      for (int unsigned i = 0; i < W; i++) begin
        if (ck_slot[e] == slot_t'(i)) ck_d = head_q + ptr_t'(alloc_upto[i]);
      end
    end
    always_ff @(posedge clk) begin
      if (ck_we[e]) ck_head_q[e] <= ck_d;
    end
  end

endmodule
