// wh_tb_irq_agent: drives the four interrupt levels of wh_core on the core clock.
// Each level is the OR of the agent's own schedule and, for the software and timer
// interrupts, the CLINT device (msip; mtime >= mtimecmp). The agent's levels are held
// in the interrupt-acknowledge device as mip bits (3 MSI, 7 MTI, 9 SEI, 11 MEI): like an
// interrupt source, the agent raises a level and holds it until software clears it
// there (the integration chapter: the source holds its level until software clears the
// cause in the source).
// Schedules: add_event(cycle, mip_mask) raises the given levels at a core cycle counted
// from the last reset release; start_random() raises each line of a mask again after a
// random 1..interval core cycles once it has been acknowledged.
class wh_tb_irq_agent;
  localparam bit [63:0] MIP_MSI = 64'h008;
  localparam bit [63:0] MIP_MTI = 64'h080;
  localparam bit [63:0] MIP_SEI = 64'h200;
  localparam bit [63:0] MIP_MEI = 64'h800;

  virtual wh_tb_irq_if vif;
  wh_tb_io             io;
  wh_tb_rng            rng;
  longint unsigned     cycle;           // core cycles since the last restart()
  protected longint unsigned ev_cycle[$];
  protected bit [63:0] ev_mask[$];
  protected bit [63:0] random_mask;
  protected int unsigned random_interval;
  protected longint unsigned next_raise[4];
  longint unsigned     n_raised[4];     // MSI, MTI, SEI, MEI

  function new(virtual wh_tb_irq_if vif_arg, wh_tb_io io_arg, int unsigned seed);
    vif = vif_arg;
    io = io_arg;
    rng = new(64'(seed), 64'h1A0);
    random_mask = '0;
    random_interval = 0;
    restart();
    foreach (n_raised[i]) n_raised[i] = 0;
    vif.irq_m_ext = 1'b0;
    vif.irq_s_ext = 1'b0;
    vif.irq_m_timer = 1'b0;
    vif.irq_m_soft = 1'b0;
  endfunction

  // Clears the schedule; called at each reset of the core.
  function void restart();
    cycle = 0;
    ev_cycle.delete();
    ev_mask.delete();
    random_mask = '0;
    io.irq_levels = '0;
  endfunction

  function void add_event(longint unsigned at, bit [63:0] mip_mask);
    ev_cycle.push_back(at);
    ev_mask.push_back(mip_mask);
  endfunction

  function void start_random(bit [63:0] mip_mask, int unsigned interval);
    random_mask = mip_mask & (MIP_MSI | MIP_MTI | MIP_SEI | MIP_MEI);
    random_interval = interval;
    for (int i = 0; i < 4; i++) next_raise[i] = cycle + rng.range(1, 64'(interval));
  endfunction

  function void stop_random();
    random_mask = '0;
  endfunction

  protected static function bit [63:0] line_bit(int i);
    case (i)
      0: return MIP_MSI;
      1: return MIP_MTI;
      2: return MIP_SEI;
      default: return MIP_MEI;
    endcase
  endfunction

  protected function void raise(bit [63:0] m);
    for (int i = 0; i < 4; i++) begin
      if ((m & line_bit(i)) != 0 && (io.irq_levels & line_bit(i)) == 0) n_raised[i]++;
    end
    io.irq_levels |= m;
  endfunction

  // One core clock edge.
  function void tick();
    cycle++;
    for (int k = ev_cycle.size() - 1; k >= 0; k--) begin
      if (ev_cycle[k] <= cycle) begin
        raise(ev_mask[k]);
        ev_cycle.delete(k);
        ev_mask.delete(k);
      end
    end
    for (int i = 0; i < 4; i++) begin
      if ((random_mask & line_bit(i)) == 0) continue;
      if ((io.irq_levels & line_bit(i)) != 0) begin
        next_raise[i] = cycle + rng.range(1, 64'(random_interval));
      end else if (cycle >= next_raise[i]) begin
        raise(line_bit(i));
      end
    end
    vif.drv_cb.irq_m_soft <= (io.irq_levels & MIP_MSI) != 0 || io.msip;
    vif.drv_cb.irq_m_timer <= (io.irq_levels & MIP_MTI) != 0 || io.timer_level();
    vif.drv_cb.irq_s_ext <= (io.irq_levels & MIP_SEI) != 0;
    vif.drv_cb.irq_m_ext <= (io.irq_levels & MIP_MEI) != 0;
  endfunction

  function void report();
    $display("tb: interrupts raised: MSI %0d, MTI %0d, SEI %0d, MEI %0d", n_raised[0], n_raised[1],
             n_raised[2], n_raised[3]);
  endfunction
endclass
