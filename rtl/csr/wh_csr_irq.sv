// wh_csr_irq: interrupt selection of the trap and CSR unit.
//
// Function: an interrupt is pending-and-enabled when its mip and mie bits are set. One not
//   delegated by mideleg is takeable below M, or in M with mstatus.MIE; a delegated one in
//   U, or in S with mstatus.SIE, never in M. None is takeable in debug mode or while
//   single-stepping (dcsr.stepie = 0). The highest takeable one, in the order MBEI, MEI,
//   MSI, MTI, SEI, SSI, STI, LCOFI with every M interrupt before every S interrupt, is the
//   pending interrupt. wfi_wakeup: any pending-and-enabled interrupt, whatever the global
//   enables and delegation, or a halt request.
// Latency: outputs registered: a change of mip, mie, mideleg, mstatus or the privilege in
//   cycle t is seen by the ROB in t+1.
// Handshakes: none.
module wh_csr_irq
  import wh_isa_pkg::*;
(
  input  logic       clk,
  input  logic       rst_n,
  input  priv_e      priv,
  input  logic       debug_mode,
  input  logic       dcsr_step,
  input  logic       mstatus_mie,
  input  logic       mstatus_sie,
  input  xlen_t      mie,
  input  xlen_t      mideleg,
  input  xlen_t      mip,
  input  logic       debug_req,
  output logic       irq_pending,
  output logic [4:0] irq_cause,
  output logic       wfi_wakeup
);

  localparam int unsigned NUM_IRQ = 8;
  // Interrupt codes from the highest to the lowest priority
  localparam logic [4:0] IRQ_ORDER[NUM_IRQ] = '{
      5'(IRQ_BUS_ERR),
      5'(IRQ_M_EXT),
      5'(IRQ_M_SOFT),
      5'(IRQ_M_TIMER),
      5'(IRQ_S_EXT),
      5'(IRQ_S_SOFT),
      5'(IRQ_S_TIMER),
      5'(IRQ_LCOF)
  };

  xlen_t pend;
  logic m_ok;
  logic s_ok;
  xlen_t m_set;
  xlen_t s_set;
  logic take_d;
  logic [4:0] cause_d;

  assign pend = mip & mie;
  assign m_ok = priv != PRIV_M || mstatus_mie;
  assign s_ok = priv == PRIV_U || (priv == PRIV_S && mstatus_sie);
  assign m_set = (m_ok && !debug_mode && !dcsr_step) ? pend & ~mideleg : '0;
  assign s_set = (s_ok && !debug_mode && !dcsr_step) ? pend & mideleg : '0;

  always_comb begin
    take_d = 1'b0;
    cause_d = '0;
    // Lowest priority first, so that the highest takeable one is assigned last
    for (int k = NUM_IRQ - 1; k >= 0; k--) begin
      if (s_set[{1'b0, IRQ_ORDER[k]}]) begin
        take_d = 1'b1;
        cause_d = IRQ_ORDER[k];
      end
    end
    for (int k = NUM_IRQ - 1; k >= 0; k--) begin
      if (m_set[{1'b0, IRQ_ORDER[k]}]) begin
        take_d = 1'b1;
        cause_d = IRQ_ORDER[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_pending <= 1'b0;
      irq_cause <= '0;
      wfi_wakeup <= 1'b0;
    end else begin
      irq_pending <= take_d;
      irq_cause <= cause_d;
      wfi_wakeup <= (pend != '0) || debug_req;
    end
  end

endmodule
