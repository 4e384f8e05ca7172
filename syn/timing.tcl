# Static timing of a synthesized netlist (make synth), run by the flow's `run` target so
# that the flow's environment (libraries, corners, results folder) is set.
#
# Reads 1_synth.odb and the SDC, and writes $REPORTS_DIR/wh_timing.rpt: worst setup slack
# per clock at the slow corner (WC), cell count and area, the same per unit, the worst
# paths of each path group with their logic depth, and the crossing check below. Before placement there are no wires and no buffer trees:
# a net's delay is that of its driver into the pin loads it has.
# The last line printed is "wh_timing: done"; the Makefile fails without it (also when the
# crossing check fails).

# The constraints are read from the project's SDC (SDC_FILE), not from the copy the flow
# made at synthesis, so that a netlist is timed with the current constraints.
source $::env(SCRIPTS_DIR)/load.tcl
file copy -force $::env(SDC_FILE) $::env(RESULTS_DIR)/wh_timing.sdc
load_design 1_synth.odb wh_timing.sdc

set corner WC
set rpt $::env(REPORTS_DIR)/wh_timing.rpt
set paths_per_group [expr {[info exists ::env(WH_PATHS)] ? $::env(WH_PATHS) : 10}]
set out [open $rpt w]

proc wh_line {out text} {
  puts $out $text
  puts "wh_timing: $text"
}

# Port names, to tell a port from a cell pin on a path
foreach port [concat [all_inputs] [all_outputs]] {
  set ::wh_port([get_full_name $port]) 1
}

proc wh_is_port {pin} {
  return [info exists ::wh_port([get_full_name $pin])]
}

proc wh_ps {seconds} {
  return [format %.1f [expr {$seconds * 1e12}]]
}

# Logic depth of a path: cells passed through, not counting the launching flop
proc wh_depth {path_end} {
  set depth 0
  set pins [[$path_end path] pins]
  foreach pin $pins {
    if {![wh_is_port $pin] && [get_property $pin direction] eq "output"} {
      incr depth
    }
  }
  if {![wh_is_port [lindex $pins 0]]} {
    incr depth -1
  }
  return $depth
}

proc wh_start {path_end} {
  return [get_full_name [[[$path_end path] start_path] pin]]
}

# Worst setup slack per clock: without other path groups, each capture clock is one
foreach end [find_timing_paths -path_delay max -scenes $corner -group_path_count 1] {
  set name [get_name [$end target_clk]]
  set slack($name) [wh_ps [$end slack]]
}

# Crossing check (wh_core): every timed path between core_clk and sys_clk must start at a
# flop of a crossing cell (Gray pointer, asynchronous FIFO entry, handshake holding
# register) or end at a synchronizer's first flop; the SDC's exceptions are written for
# those alone. Any other path bypasses the common cells: it is listed and the script fails.
set cross_start {(wr|rd)_gray_q|u_(aw|w|ar|b|r)_fifo[./]mem_q|hold_q}
set cross_end {sync_q\[0\]}
set cross_bad {}
set cross_count 0
set cross_worst 0.0
set has_sys_clk [expr {[llength [get_clocks -quiet sys_clk]] > 0}]
if {$has_sys_clk} {
  foreach {from to} {core_clk sys_clk sys_clk core_clk} {
    foreach end [find_timing_paths -path_delay max -scenes $corner -from [get_clocks $from] \
      -to [get_clocks $to] -group_path_count 1000000 -endpoint_path_count 1] {
      incr cross_count
      if {$cross_count == 1 || [$end slack] < $cross_worst} {
        set cross_worst [$end slack]
      }
      set start [wh_start $end]
      set stop [get_full_name [$end pin]]
      if {![regexp $cross_start $start] && ![regexp $cross_end $stop]} {
        lappend cross_bad [format "%8s %3d  %s -> %s" [wh_ps [$end slack]] [wh_depth $end] \
          $start $stop]
      }
    }
  }
}

# Path groups by kind, so that register-to-register paths are not hidden behind port paths
set regs [all_registers]
group_path -name reg2reg -from $regs -to $regs
group_path -name in2reg -from [all_inputs -no_clocks] -to $regs
group_path -name reg2out -from $regs -to [all_outputs]
group_path -name in2out -from [all_inputs -no_clocks] -to [all_outputs]

set insts [get_cells -hierarchical *]
set macros 0
foreach inst $insts {
  if {[string match fake* [get_property $inst ref_name]]} {
    incr macros
  }
}
wh_line $out "design $::env(DESIGN_NAME) ($::env(DESIGN_NICKNAME)), corner $corner"
wh_line $out "cells [llength $insts] (RAM macros $macros)"
wh_line $out "area [format %.1f [expr {[rsz::design_area] * 1e12}]] um^2"
foreach clk [all_clocks] {
  set name [get_name $clk]
  if {[info exists slack($name)]} {
    wh_line $out "worst setup slack $name $slack($name) ps"
  } else {
    wh_line $out "worst setup slack $name none (no constrained path)"
  }
}

# Cells, area and worst setup slack per unit (the first instance of a cell's name; the
# top's own cells are "top"). The slack is that of the unit's worst register or macro input.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set unit top
  regexp {^\\?(u_[A-Za-z0-9_]+)[./]} [$inst getName] -> unit
  set master [$inst getMaster]
  if {![info exists unit_cells($unit)]} {
    set unit_cells($unit) 0
    set unit_area($unit) 0.0
  }
  incr unit_cells($unit)
  set unit_area($unit) [expr {$unit_area($unit) + \
    double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
# (get_property gives the slack in the library's time unit, ps)
foreach pin [all_registers -data_pins] {
  set slack_s [get_property $pin slack_max]
  if {![string is double -strict $slack_s]} {
    continue
  }
  set name [get_full_name $pin]
  set unit top
  regexp {^\\?(u_[A-Za-z0-9_]+)[./]} $name -> unit
  if {![info exists unit_slack($unit)] || $slack_s < $unit_slack($unit)} {
    set unit_slack($unit) $slack_s
    set unit_end($unit) $name
  }
}
puts $out "\n== units: cells, area um^2, worst setup slack ps at a register input, its endpoint"
foreach unit [lsort [array names unit_cells]] {
  if {[info exists unit_slack($unit)]} {
    set text [format "%-14s %9d %11.1f %8.1f  %s" $unit $unit_cells($unit) \
      $unit_area($unit) $unit_slack($unit) $unit_end($unit)]
  } else {
    set text [format "%-14s %9d %11.1f %8s" $unit $unit_cells($unit) $unit_area($unit) none]
  }
  puts $out $text
  puts "wh_timing: unit $text"
}

if {$has_sys_clk} {
  wh_line $out "crossings: $cross_count timed endpoints between core_clk and sys_clk (worst\
 slack [wh_ps $cross_worst] ps), [llength $cross_bad] outside the crossing cells"
  foreach line $cross_bad {
    wh_line $out "crossing outside the common cells: $line"
  }
} else {
  wh_line $out "crossings: none checked (one clock)"
}

foreach group {reg2reg in2reg reg2out in2out} {
  set ends [find_timing_paths -path_delay max -scenes $corner -path_group $group \
    -group_path_count $paths_per_group -endpoint_path_count 1 -unique_paths_to_endpoint]
  puts $out "\n== $group: $paths_per_group worst endpoints (slack ps, depth, start -> end)"
  foreach end $ends {
    puts $out [format "%8s %3d  %s -> %s" [wh_ps [$end slack]] [wh_depth $end] \
      [wh_start $end] [get_full_name [$end pin]]]
  }
  puts $out "\n== $group: worst path"
  close $out
  report_checks -path_delay max -scenes $corner -path_group $group -fields {fanout} \
    -digits 1 >> $rpt
  set out [open $rpt a]
}
close $out
puts "wh_timing: report $rpt"
if {[llength $cross_bad] > 0} {
  puts "wh_timing: FAILED, [llength $cross_bad] paths between the clocks bypass the common cells"
  exit 1
}
puts "wh_timing: done"
