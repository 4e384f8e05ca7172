// wh_rename_src: sources, stale registers and wake tags of the RN2 group.
//
// Function: resolves every source of every RN2 slot (rs1, rs2 of either class and the FP
//   rs3) to its physical register, its wake tag and its ready bit: from the map read in
//   RN1 with the written bit and wake tag of the register's class, from an older slot of
//   the group, or from the group that left RN2 last (the last-group registers, kept
//   here). Gives each slot's own wake tag (the MOP tag for both instructions of a pair)
//   and the stale register of each destination.
// Latency: combinational from the RN2 registers, the free-list reads and the register
//   tables; the last-group registers are written when the group leaves RN2.
// Handshakes: none.
module wh_rename_src #(
  parameter int unsigned W = 4
) (
  // Clock
  input logic clk,
  // RN2 group
  input wh_rename_pkg::rn2_slot_t [W-1:0] rn2_slot,
  input logic rn2_adv,
  input logic conv,                       // the pending tail of the group is converted
  input wh_core_pkg::preg_t [W-1:0] new_preg,
  input logic [W-1:0] wr_valid,           // slots that write the map (allocating)
  // Written bits and wake tags: integer table (rs1, rs2 of each slot), FP table (rs1,
  // rs2, rs3 of each slot)
  output wh_core_pkg::preg_t [2*W-1:0] pt_rd_preg,
  input logic [2*W-1:0] pt_rd_written,
  input wh_core_pkg::preg_t [2*W-1:0] pt_rd_wake,
  output wh_core_pkg::preg_t [3*W-1:0] fpt_rd_preg,
  input logic [3*W-1:0] fpt_rd_written,
  input wh_core_pkg::preg_t [3*W-1:0] fpt_rd_wake,
  // Results
  output wh_core_pkg::preg_t [W-1:0] self_wake,
  output wh_core_pkg::iq_src_t [W-1:0] src1,
  output wh_core_pkg::iq_src_t [W-1:0] src2,
  output wh_core_pkg::iq_src_t [W-1:0] src3,
  output wh_core_pkg::preg_t [W-1:0] prs1,
  output wh_core_pkg::preg_t [W-1:0] prs2,
  output wh_core_pkg::preg_t [W-1:0] prs3,
  output wh_core_pkg::preg_t [W-1:0] stale
);

  import wh_core_pkg::*;
  import wh_rename_pkg::*;

  if (W < 1 || W > MAX_W) begin : g_check_w
    $fatal(1, "wh_rename_src: W must be between 1 and 4");
  end

  // ---------------------------------------------------------------------------
  // Last-group registers
  // ---------------------------------------------------------------------------
  last_slot_t [W-1:0] last_q;

  always_ff @(posedge clk) begin
    if (rn2_adv) begin
      for (int unsigned i = 0; i < W; i++) begin
        last_q[i].rd <= reg_key(rn2_slot[i].uop.rd_fp, rn2_slot[i].uop.rd);
        last_q[i].alloc <= wr_valid[i];
        last_q[i].preg <= new_preg[i];
        last_q[i].wake <= self_wake[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wake tags of the group's destinations
  // ---------------------------------------------------------------------------
  always_comb begin : p_self_wake
    for (int unsigned i = 0; i < W; i++) begin
      self_wake[i] = new_preg[i];
      if (rn2_slot[i].role == ROLE_TAIL) begin
        for (int unsigned k = 0; k < W; k++) begin
          if (rn2_slot[i].partner == slot_t'(k)) self_wake[i] = new_preg[k];
        end
      end else if ((rn2_slot[i].role == ROLE_PTAIL) && conv) begin
        for (int unsigned k = 0; k < W; k++) begin
          if (rn2_slot[i].partner == slot_t'(k)) self_wake[i] = last_q[k].preg;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register-table reads: the map value read in RN1 addresses the table of its class
  // ---------------------------------------------------------------------------
  always_comb begin : p_pt_addr
    for (int unsigned i = 0; i < W; i++) begin
      pt_rd_preg[2*i] = rn2_slot[i].src1.map_preg;
      pt_rd_preg[2*i+1] = rn2_slot[i].src2.map_preg;
      fpt_rd_preg[3*i] = rn2_slot[i].src1.map_preg;
      fpt_rd_preg[3*i+1] = rn2_slot[i].src2.map_preg;
      fpt_rd_preg[3*i+2] = rn2_slot[i].src3.map_preg;
    end
  end

  // Source state: the physical register, and the tag and ready bit for the IQ
  function automatic iq_src_t mk_src(src_ref_t r, logic v, logic fp, logic wr, preg_t wk,
                                     preg_t [W-1:0] np, preg_t [W-1:0] sw, last_slot_t [W-1:0] lg,
                                     output preg_t prs);
    iq_src_t s;
    s.valid = v;
    s.fp = v && fp;
    s.ready = 1'b1;
    s.tag = '0;
    prs = '0;
    if (v && (r.from == SRC_GRP)) begin
      s.ready = 1'b0;
      for (int unsigned k = 0; k < W; k++) begin
        if (r.slot == slot_t'(k)) begin
          prs = np[k];
          s.tag = sw[k];
        end
      end
    end else if (v && (r.from == SRC_PREV)) begin
      s.ready = 1'b0;
      for (int unsigned k = 0; k < W; k++) begin
        if (r.slot == slot_t'(k)) begin
          prs = lg[k].preg;
          s.tag = lg[k].wake;
        end
      end
    end else if (v) begin
      prs = r.map_preg;
      s.ready = wr;
      s.tag = wr ? r.map_preg : wk;
    end
    return s;
  endfunction

  function automatic preg_t stale_of(src_ref_t r, preg_t [W-1:0] np, last_slot_t [W-1:0] lg);
    preg_t p;
    p = r.map_preg;
    for (int unsigned k = 0; k < W; k++) begin
      if ((r.from == SRC_GRP) && (r.slot == slot_t'(k))) p = np[k];
      if ((r.from == SRC_PREV) && (r.slot == slot_t'(k))) p = lg[k].preg;
    end
    return p;
  endfunction

  always_comb begin : p_sources
    for (int unsigned i = 0; i < W; i++) begin
      logic f1;
      logic f2;
      f1 = rn2_slot[i].uop.rs1_fp;
      f2 = rn2_slot[i].uop.rs2_fp;
      src1[i] = mk_src(rn2_slot[i].src1, rn2_slot[i].rs1_v, f1,
                       f1 ? fpt_rd_written[3*i] : pt_rd_written[2*i],
                       f1 ? fpt_rd_wake[3*i] : pt_rd_wake[2*i], new_preg, self_wake, last_q,
                       prs1[i]);
      src2[i] = mk_src(rn2_slot[i].src2, rn2_slot[i].rs2_v, f2,
                       f2 ? fpt_rd_written[3*i+1] : pt_rd_written[2*i+1],
                       f2 ? fpt_rd_wake[3*i+1] : pt_rd_wake[2*i+1], new_preg, self_wake,
                       last_q, prs2[i]);
      src3[i] = mk_src(rn2_slot[i].src3, rn2_slot[i].rs3_v, 1'b1, fpt_rd_written[3*i+2],
                       fpt_rd_wake[3*i+2], new_preg, self_wake, last_q, prs3[i]);
      stale[i] = rn2_slot[i].alloc ? stale_of(rn2_slot[i].dst, new_preg, last_q) : '0;
    end
  end

endmodule
