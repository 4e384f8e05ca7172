// wh_tb_irq_if: the four interrupt inputs of wh_core. The interrupt agent drives them
// through drv_cb (1 ps after a core clock edge; the core synchronizes them); the trace
// monitor samples the levels the core is given through mon_cb.
interface wh_tb_irq_if (
  input logic clk
);
  logic irq_m_ext;
  logic irq_s_ext;
  logic irq_m_timer;
  logic irq_m_soft;

  clocking drv_cb @(posedge clk);
    default output #1;
    output irq_m_ext, irq_s_ext, irq_m_timer, irq_m_soft;
  endclocking

  clocking mon_cb @(posedge clk);
    default input #1step;
    input irq_m_ext, irq_s_ext, irq_m_timer, irq_m_soft;
  endclocking
endinterface
