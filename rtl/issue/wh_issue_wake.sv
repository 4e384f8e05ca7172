// wh_issue_wake: fixed-latency broadcasts of the scheduler and the effective wakeup bus.
//
// Function: every issued grant with a destination to broadcast starts a record (class and
//   tag, speculative load set, a load's own slot, branch mask, delay). Stage 1 of a port's
//   delay line is the RF-stage issue register; a record moves one stage a cycle and
//   broadcasts (its set with a load's own slot added) in the stage equal to its delay: 1
//   for single-cycle producers and FMISC/FCVT, 2 for loads and CSR accesses,
//   MUL_LATENCY - 1 for multiplies, FMA_LATENCY - 1 for an FMA, 2 * FMA_LATENCY - 1 for
//   an FP pair. A record in its broadcast stage broadcasts whatever this cycle's flush,
//   kill and replay do (a receiver it wakes is removed by the same flush or kill, or keeps
//   the replayed slot and is cleared in the next cycle); they drop a record before its
//   broadcast stage, and a record that moves on loses the slots resolved and the mask
//   bits cleared. The bus is each port's broadcast (P0..P7), then div_wakeup, lsu_wakeup
//   and fdiv_wakeup, in two parts: wake, the candidates from registers only (the set still
//   holds the slots resolved now), and wake_ok, the qualifier (the external valids).
// Latency: a record started in SL of cycle t broadcasts in t + delay.
// Handshakes: none. At most one record of a port is in its broadcast stage in a cycle (P0
//   is not granted in the cycle after a CSR access; on P6 and P7 every record broadcasts
//   3 cycles before its result slot, which the result-slot reservation keeps unique).
module wh_issue_wake #(
  parameter int unsigned MUL_LATENCY = 3,
  parameter int unsigned FMA_LATENCY = 4
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Records started by this cycle's grants
  input wh_issue_pkg::wake_rec_t [wh_core_pkg::NUM_PORTS-1:0] rec_start,
  // Wakeups from outside the scheduler
  input wh_core_pkg::wakeup_t div_wakeup,
  input wh_core_pkg::wakeup_t lsu_wakeup,
  input wh_core_pkg::wakeup_t fdiv_wakeup,
  // Load resolution, branch, flush
  input wh_core_pkg::ld_spec_t resolved,
  input wh_core_pkg::ld_spec_t replayed,
  input wh_core_pkg::br_mask_t cleared,
  input wh_core_pkg::br_mask_t kill_mask,
  input logic flush,
  // Broadcasts of this cycle: candidates (from registers) and their qualifiers
  output wh_core_pkg::wakeup_t [wh_issue_pkg::NUM_WAKE-1:0] wake,
  output logic [wh_issue_pkg::NUM_WAKE-1:0] wake_ok
);

  import wh_core_pkg::*;
  import wh_issue_pkg::*;

  localparam int unsigned MUL_WAKE_DELAY = (MUL_LATENCY > 1) ? MUL_LATENCY - 1 : 1;

  localparam int unsigned FMA_PAIR_WAKE_DELAY = 2 * FMA_LATENCY - 1;

  if (MUL_WAKE_DELAY > MAX_WAKE_DELAY) begin : g_check_mul
    $fatal(1, "wh_issue_wake: MUL_LATENCY must be at most 8");
  end
  if (FMA_LATENCY < 2 || FMA_PAIR_WAKE_DELAY > MAX_WAKE_DELAY) begin : g_check_fma
    $fatal(1, "wh_issue_wake: FMA_LATENCY must be between 2 and 4");
  end

  // Delay-line depth of each port: the longest delay of the records it can start.
  function automatic int unsigned port_depth(int unsigned p);
    if (p == 32'(PORT_ALU0)) begin
      return CSR_WAKE_DELAY;
    end else if (p == 32'(PORT_MDU)) begin
      return MUL_WAKE_DELAY;
    end else if (p == 32'(PORT_LOAD)) begin
      return LOAD_WAKE_DELAY;
    end else if (p == 32'(PORT_FP0) || p == 32'(PORT_FP1)) begin
      return FMA_PAIR_WAKE_DELAY;
    end
    return 1;
  endfunction

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    localparam int unsigned DEPTH = port_depth(p);

    // Stage s of the port's delay line (stage 1 is the RF-stage issue register)
    logic [DEPTH:1] valid_q;
    logic [DEPTH:1] fp_q;
    preg_t [DEPTH:1] tag_q;
    ld_spec_t [DEPTH:1] spec_q;
    ld_spec_t [DEPTH:1] own_q;
    br_mask_t [DEPTH:1] mask_q;
    wake_delay_t [DEPTH:1] delay_q;
    logic [DEPTH:1] killed;
    logic [DEPTH:1] live;
    logic [DEPTH:1] eff;
    logic [DEPTH:1] bcast;
    wakeup_t bus;
    logic bus_ok;

    // A record moves on when it is live (no slot of its set replayed now) and neither
    // flushed nor killed. A broadcast whose producer is killed or flushed in this cycle can
    // only wake instructions younger than the producer, which the same kill or flush
    // removes (entries, dispatch slots), and marks ready in the tag ready table a register
    // that the kill or flush returns to the free list, whose next allocation clears it
    // again; so the flush and the kill stay out of the bus qualifier, and so does the
    // replay (see the header). kill_mask is the one-hot kill bit, so the kill test is an
    // AND-OR with a register.
    always_comb begin : p_effective
      for (int unsigned s = 1; s <= DEPTH; s++) begin
        killed[s] = (mask_q[s] & kill_mask) != '0;
        live[s] = (spec_q[s] & replayed) == '0;
        eff[s] = valid_q[s] && !flush && !killed[s] && live[s];
      end
    end

    // The broadcast stage is chosen from registers alone (at most one record of the port is
    // in its broadcast stage).
    always_comb begin : p_bus
      bus = '0;
      bus_ok = 1'b0;
      for (int unsigned s = 1; s <= DEPTH; s++) begin
        bcast[s] = valid_q[s] && (delay_q[s] == wake_delay_t'(s));
        if (bcast[s]) begin
          bus.valid = 1'b1;
          bus.fp = fp_q[s];
          bus.tag = tag_q[s];
          bus.ld_spec = spec_q[s] | own_q[s];
          bus_ok = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        valid_q[1] <= rec_start[p].valid && !flush;
        for (int unsigned s = 2; s <= DEPTH; s++) begin
          valid_q[s] <= eff[s-1] && (delay_q[s-1] > wake_delay_t'(s - 1));
        end
      end
    end

    always_ff @(posedge clk) begin
      fp_q[1] <= rec_start[p].fp;
      tag_q[1] <= rec_start[p].tag;
      spec_q[1] <= rec_start[p].spec;
      own_q[1] <= rec_start[p].own;
      mask_q[1] <= rec_start[p].mask;
      delay_q[1] <= rec_start[p].delay;
      for (int unsigned s = 2; s <= DEPTH; s++) begin
        fp_q[s] <= fp_q[s-1];
        tag_q[s] <= tag_q[s-1];
        spec_q[s] <= spec_q[s-1] & ~resolved;
        own_q[s] <= own_q[s-1];
        mask_q[s] <= mask_q[s-1] & ~cleared;
        delay_q[s] <= delay_q[s-1];
      end
    end

    assign wake[p] = bus;
    assign wake_ok[p] = bus_ok;
  end

  // Wakeups from the dividers and the LSU carry no branch mask and, like the records, are
  // not qualified by the replay of their cycle. Their valid is the qualifier
  // (lsu_wakeup.valid is late). The integer divider writes integer registers and the FP
  // divide and square-root unit FP registers, so their class is fixed here; the LSU gives
  // the class of each load's destination.
  always_comb begin : p_external
    wake[WAKE_POS_DIV] = div_wakeup;
    wake[WAKE_POS_DIV].valid = 1'b1;
    wake[WAKE_POS_DIV].fp = 1'b0;
    wake_ok[WAKE_POS_DIV] = div_wakeup.valid;
    wake[WAKE_POS_LSU] = lsu_wakeup;
    wake[WAKE_POS_LSU].valid = 1'b1;
    wake_ok[WAKE_POS_LSU] = lsu_wakeup.valid;
    wake[WAKE_POS_FDIV] = fdiv_wakeup;
    wake[WAKE_POS_FDIV].valid = 1'b1;
    wake[WAKE_POS_FDIV].fp = 1'b1;
    wake_ok[WAKE_POS_FDIV] = fdiv_wakeup.valid;
  end

endmodule
