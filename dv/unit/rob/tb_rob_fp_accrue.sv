// tb_rob_fp_accrue: a monitor of the ROB's FP accrual at commit, bound into wh_rob by the
// rob_fp benches, written from the ROB chapter (sections "Allocation (DS)", "Completion",
// "Commit slots", "FP state at commit") and the chapter "F and D in the core" (section
// "Completion, commit, fflags and mstatus.FS").
//
// It keeps, per ROB entry, the fp_dirty bit written at allocation (entry tail + s of
// slot s, flags cleared) and the OR of the flags of the FP completion sources (fp0, fp1,
// fdiv) since then. In every cycle the entries of the valid commit slots are the
// retiring ones; wh_trap_if.fflags_accrue must be the OR of their flags and
// wh_trap_if.fp_dirty the OR of their fp_dirty bits (both zero in a cycle without a
// retirement). Which instructions retire is the ROB's own commit output, checked by
// tb_rob against its model; this monitor checks the accrual against those retirements.
// A mismatch fails at once; at the end of the simulation the test fails if no commit
// cycle accrued flags or set fp_dirty.
module tb_rob_fp_accrue
  import wh_core_pkg::*;
#(
  parameter int unsigned W = 4,
  parameter int unsigned N = 128
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic         [W-1:0] alloc_valid,
  input rob_entry_t   [W-1:0] alloc_entry,
  input rob_ptr_t             alloc_tail,
  input complete_t            comp_fp0,
  input complete_t            comp_fp1,
  input complete_t            comp_fdiv,
  input commit_slot_t [W-1:0] slots,
  input fflags_t              fflags_accrue,
  input logic                 fp_dirty
);

  fflags_t m_flags[N];
  bit m_dirty[N];
  int unsigned n_accrue;
  int unsigned n_dirty;
  int unsigned n_checked;

  initial begin
    n_accrue = 0;
    n_dirty = 0;
    n_checked = 0;
  end

  function automatic int unsigned entry_of(rob_ptr_t tail, int unsigned s);
    int unsigned e;
    e = int'(tail[ROB_IDX_BITS-1:0]) + s;
    return (e >= N) ? e - N : e;
  endfunction

  // Expected accrual of the retiring entries of this cycle
  function automatic void expected(output fflags_t acc, output bit dirty);
    acc = '0;
    dirty = 1'b0;
    for (int unsigned j = 0; j < W; j++) begin
      if (slots[j].valid) begin
        acc |= m_flags[slots[j].rob_idx];
        dirty |= m_dirty[slots[j].rob_idx];
      end
    end
  endfunction

  // Values of the cycle, sampled before its rising edge; allocation after the completions
  // of the same cycle (an entry written at allocation has no completion yet)
  always @(posedge clk) begin
    fflags_t acc;
    bit dirty;
    if (rst_n) begin
      expected(acc, dirty);
      if (fflags_accrue !== acc || fp_dirty !== dirty) begin
        tb_common_pkg::tb_fail($sformatf(
                               "ROB FP accrual: fflags_accrue %b fp_dirty %b, model %b %b",
                               fflags_accrue,
                               fp_dirty,
                               acc,
                               dirty
                               ));
      end
      n_checked <= n_checked + 1;
      if (acc != '0) n_accrue <= n_accrue + 1;
      if (dirty) n_dirty <= n_dirty + 1;
      for (int unsigned k = 0; k < N; k++) begin
        fflags_t f;
        f = m_flags[k];
        if (comp_fp0.valid && comp_fp0.rob_idx == rob_idx_t'(k)) f |= comp_fp0.fflags;
        if (comp_fp1.valid && comp_fp1.rob_idx == rob_idx_t'(k)) f |= comp_fp1.fflags;
        if (comp_fdiv.valid && comp_fdiv.rob_idx == rob_idx_t'(k)) f |= comp_fdiv.fflags;
        for (int unsigned s = 0; s < W; s++) begin
          if (alloc_valid[s] && entry_of(alloc_tail, s) == k) begin
            f = '0;
            m_dirty[k] <= alloc_entry[s].fp_dirty;
          end
        end
        m_flags[k] <= f;
      end
    end
  end

  final begin
    if (n_accrue == 0 || n_dirty == 0) begin
      $display("TEST FAILED: ROB FP accrual: %0d cycles checked, %0d with flags, %0d with fp_dirty",
               n_checked, n_accrue, n_dirty);
    end
  end

endmodule

bind wh_rob tb_rob_fp_accrue #(
    .W(W),
    .N(N)
) u_tb_fp_accrue (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_valid  (alloc.valid),
    .alloc_entry  (alloc.entry),
    .alloc_tail   (alloc.tail),
    .comp_fp0     (complete.fp0),
    .comp_fp1     (complete.fp1),
    .comp_fdiv    (complete.fdiv),
    .slots        (commit.slot),
    .fflags_accrue(trap.fflags_accrue),
    .fp_dirty     (trap.fp_dirty)
);
