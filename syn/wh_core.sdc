# Timing constraints of wh_core, and of one unit synthesized alone (unit-by-unit flow).
# Units of the ASAP7 libraries: ps.
#
# wh_core: core_clk 400 MHz and sys_clk 250 MHz, asynchronous to each other. Every path
# between them goes through a common crossing cell (wh_sync_2ff, wh_fifo_async,
# wh_sync_handshake, wh_reset_sync); the exceptions below name those cells' flops.
# A unit top has one clock port, clk, which is core_clk.

set core_period 2500.0
set sys_period 4000.0
# Share of a period taken outside the block, on each port: the SoC's launch or capture
# logic and wiring at the top, the neighbouring unit's logic at a unit's boundary
set io_share 0.3

# wh_core (and its AXI bridge alone) has core_clk and sys_clk; a unit has clk
set is_top [expr {[llength [get_ports -quiet core_clk]] > 0}]

if {$is_top} {
  create_clock -name core_clk -period $core_period [get_ports core_clk]
  create_clock -name sys_clk -period $sys_period [get_ports sys_clk]
} else {
  create_clock -name core_clk -period $core_period [get_ports clk]
}

# Input and output delays. The output delay is the SoC's setup budget. Inputs are driven
# by a buffer and outputs see a few gate loads.
set_input_delay [expr {$core_period * $io_share}] -clock core_clk [all_inputs -no_clocks]
set_output_delay [expr {$core_period * $io_share}] -clock core_clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4.0 [all_outputs]  ;# fF

proc wh_ports {patterns} {
  return [get_ports -quiet $patterns]
}

if {$is_top} {
  # AXI4 ports, mtime and sys_rst_n belong to sys_clk: their delays replace the core_clk
  # ones above. (sys.* are the system-side ports of the AXI bridge, wh_axi_async_bridge,
  # when it is synthesized alone to check these crossing constraints.)
  set sys_in [wh_ports {mtime* sys_rst_n}]
  set sys_out {}
  foreach port [wh_ports {m_axi_* sys.*}] {
    if {[get_property $port direction] eq "input"} {
      lappend sys_in $port
    } else {
      lappend sys_out $port
    }
  }
  set_input_delay [expr {$sys_period * $io_share}] -clock sys_clk $sys_in
  set_output_delay [expr {$sys_period * $io_share}] -clock sys_clk $sys_out

  # The two clocks come from unrelated sources, with no phase relation. -allow_paths
  # keeps the paths between them timed: each crossing below gets its own bound, and a
  # path between the domains that is not one of them is checked as a synchronous path
  # (at the closest pair of edges, 0.5 ns) and fails, which exposes a crossing that
  # bypasses the common cells.
  set_clock_groups -asynchronous -allow_paths -group core_clk -group sys_clk

  # Asynchronous inputs. irq_* and debug_req are levels that the SoC changes at any
  # time; each goes straight into the first flop of a wh_sync_2ff, which may go
  # metastable and is given a full cycle to resolve by the next stage.
  set levels [wh_ports {irq_m_ext irq_s_ext irq_m_timer irq_m_soft debug_req}]
  if {[llength $levels] > 0} {
    set_false_path -from $levels
  }
  # core_rst_n and sys_rst_n are asserted asynchronously (no clock may run) and reach
  # only the asynchronous clear of their wh_reset_sync; the release is resynchronized
  # by its flop chain, so the port has no timing relation to either clock. Only
  # wh_core has the reset synchronizers (and test_en); the bridge alone takes its
  # resets already synchronized, and there they are timed.
  set resets [wh_ports {core_rst_n sys_rst_n}]
  if {[llength [wh_ports test_en]] > 0} {
    set_false_path -from $resets
  }
  # boot_addr and hart_id are static: they must not change while core_rst_n is released
  set static [wh_ports {boot_addr* hart_id*}]
  if {[llength $static] > 0} {
    set_false_path -from $static
  }
  # test_en is 0 in functional operation (scan mode is not timed here): the reset
  # synchronizers' bypass multiplexers are then fixed to the synchronized reset
  if {[llength [wh_ports test_en]] > 0} {
    set_case_analysis 0 [get_ports test_en]
  }
}

# ----------------------------------------------------------------------------------------
# Crossings between core_clk and sys_clk (wh_core only; a unit has no second clock).
# Flops are named after the RTL registers, with . or / between instance names (a module
# kept by hierarchical synthesis adds /).
# ----------------------------------------------------------------------------------------
proc wh_flops {pattern} {
  return [get_cells -quiet -hierarchical -regexp $pattern]
}

if {$is_top} {
  set sync_first [wh_flops {.*u_sync_(rd|wr)_gray[./]sync_q\[0\].*}]
  set async_fifo_data [wh_flops {.*u_(aw|w|ar|b|r)_fifo[./]mem_q.*}]
  set handshake_hold [wh_flops {.*hold_q.*}]
  # The destination register of a handshake drives the cell's output directly, and
  # synthesis may name the flop after that output (dst_data) instead of dst_data_q
  set handshake_data [wh_flops {.*[./]dst_data(_q)?\[.*}]

  # Gray-coded FIFO pointers into the other domain's synchronizer: the bits of one
  # pointer may differ in delay by less than one period of the faster clock, so that a
  # sample is never more than one increment (one Gray bit) away from a true value.
  # Clock latency is not counted (the clocks are unrelated), and there is no hold
  # requirement on an asynchronous capture. The bound is set on every path into these
  # synchronizers, not only from the flops named *_gray_q: synthesis merges a Gray
  # pointer flop with an equal binary pointer flop (the top bit of the Gray code is the
  # top bit of the binary pointer), and the merged flop keeps the binary name.
  if {[llength $sync_first] > 0} {
    set_max_delay $core_period -ignore_clock_latency -to $sync_first
    set_false_path -hold -to $sync_first
  }
  # FIFO entries are read in the other domain only after the write pointer that covers
  # them has crossed (at least two destination cycles): their path must settle within
  # one period of the faster clock.
  if {[llength $async_fifo_data] > 0} {
    set_max_delay $core_period -ignore_clock_latency -from $async_fifo_data \
      -to [get_clocks {core_clk sys_clk}]
    set_false_path -hold -from $async_fifo_data
  }
  # The handshake's holding register is stable from capture until the acknowledge has
  # returned; the destination copies it two or three cycles after the request rises.
  # One core period bounds its skew well inside that window.
  if {[llength $handshake_hold] > 0} {
    set_max_delay $core_period -ignore_clock_latency -from $handshake_hold \
      -to $handshake_data
    set_false_path -hold -from $handshake_hold -to $handshake_data
  }
  # Every other path into the first flop of a synchronizer (a request, an acknowledge,
  # a status level) is a single bit whose capture may go metastable by design: no timing
  # relation exists, and the next synchronizer stage resolves it.
  set sync_first_bit [wh_flops {.*sync_q\[0\].*}]
  foreach cell [wh_flops {.*u_sync_(rd|wr)_gray[./]sync_q\[0\].*}] {
    set sync_first_bit [lsearch -all -inline -not -exact $sync_first_bit $cell]
  }
  if {[llength $sync_first_bit] > 0} {
    set_false_path -to $sync_first_bit
  }
}
