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
set worst_count 2000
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


# Worst paths by kind (register or port at each end), taken from the worst endpoints of
# the whole design: path groups over every register cost more memory than the machine
# has for the vision-host core.
set ends [find_timing_paths -path_delay max -scenes $corner -group_path_count $worst_count \
  -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]
foreach group {reg2reg in2reg reg2out in2out} {
  set kind_ends($group) {}
}
foreach end $ends {
  set from [expr {[wh_is_port [[[$end path] start_path] pin]] ? "in" : "reg"}]
  set to [expr {[wh_is_port [$end pin]] ? "out" : "reg"}]
  lappend kind_ends(${from}2${to}) $end
}
foreach group {reg2reg in2reg reg2out in2out} {
  puts $out "\n== $group: up to $paths_per_group worst of the $worst_count worst endpoints\
 (slack ps, depth, start -> end)"
  foreach end [lrange $kind_ends($group) 0 [expr {$paths_per_group - 1}]] {
    puts $out [format "%8s %3d  %s -> %s" [wh_ps [$end slack]] [wh_depth $end] \
      [wh_start $end] [get_full_name [$end pin]]]
  }
}
close $out
# (The path detail of report_checks -from/-to is left out: OpenROAD crashed in it on a
# register-to-output path.)
# Crossing check
# Crossing check (wh_core), on the netlist's structure: the logic from a register or port
# of one clock may reach a register or port of the other clock only from a flop of a
# crossing cell (Gray pointer, asynchronous FIFO entry, handshake holding register) or into
# a synchronizer's first flop; the SDC's exceptions are written for those alone. Any other
# connection bypasses the common cells: it is listed and the script fails.
set cross_start {(wr|rd)_gray_q|u_(aw|w|ar|b|r)_fifo[./]mem_q|hold_q}
set cross_end {sync_q\[0\]}
set cross_bad {}
set cross_count 0
set has_sys_clk [expr {[llength [get_clocks -quiet sys_clk]] > 0}]
proc wh_inst_of {pin_name} {
  return [regsub {/[^/]+$} $pin_name {}]
}
if {$has_sys_clk} {
  # Ports of sys_clk as in the SDC (the AXI ports, mtime and sys_rst_n; sys.* on the
  # bridge alone), the others of core_clk
  set sys_ports {m_axi_* sys.* mtime* sys_rst_n}
  set port_in(sys_clk) {}
  set port_in(core_clk) {}
  foreach port [all_inputs -no_clocks] {
    set clk core_clk
    foreach pattern $sys_ports {
      if {[string match $pattern [get_full_name $port]]} {
        set clk sys_clk
      }
    }
    lappend port_in($clk) $port
  }
  foreach port [all_outputs] {
    set name [get_full_name $port]
    set port_clk($name) core_clk
    foreach pattern $sys_ports {
      if {[string match $pattern $name]} {
        set port_clk($name) sys_clk
      }
    }
  }
  # Each direction is searched from its smaller side: the fan-in of the sys_clk registers
  # and ports for core_clk to sys_clk, the fan-out of the sys_clk ones for the other way
  foreach clk {core_clk sys_clk} {
    foreach cell [all_registers -clock [get_clocks $clk] -cells] {
      set reg_clk([get_full_name $cell]) $clk
    }
  }
  set sys_ends {}
  foreach pin [all_registers -clock [get_clocks sys_clk] -data_pins] {
    if {![regexp $cross_end [get_full_name $pin]]} {
      lappend sys_ends $pin
    }
  }
  foreach port [all_outputs] {
    if {$port_clk([get_full_name $port]) eq "sys_clk"} {
      lappend sys_ends $port
    }
  }
  foreach pin [get_fanin -flat -startpoints_only -to $sys_ends] {
    set name [get_full_name $pin]
    set inst [wh_inst_of $name]
    set from_core [expr {([info exists reg_clk($inst)] && $reg_clk($inst) eq "core_clk") || \
      [lsearch -exact $port_in(core_clk) $pin] >= 0}]
    if {$from_core} {
      incr cross_count
      if {![regexp $cross_start $name]} {
        lappend cross_bad "core_clk -> sys_clk: from $name"
      }
    }
  }
  set starts $port_in(sys_clk)
  foreach pin [all_registers -clock [get_clocks sys_clk] -output_pins] {
    if {![regexp $cross_start [get_full_name $pin]]} {
      lappend starts $pin
    }
  }
  foreach pin [get_fanout -flat -endpoints_only -from $starts] {
    set name [get_full_name $pin]
    set inst [wh_inst_of $name]
    set into_core [expr {([info exists reg_clk($inst)] && $reg_clk($inst) eq "core_clk") || \
      ([info exists port_clk($name)] && $port_clk($name) eq "core_clk")}]
    if {$into_core} {
      incr cross_count
      if {![regexp $cross_end $name]} {
        lappend cross_bad "sys_clk -> core_clk: into $name"
      }
    }
  }
}

set out [open $rpt a]
if {$has_sys_clk} {
  wh_line $out "crossings: $cross_count endpoints reached from the other clock,\
 [llength $cross_bad] of them outside the crossing cells"
  foreach line $cross_bad {
    wh_line $out "crossing outside the common cells: $line"
  }
} else {
  wh_line $out "crossings: none checked (one clock)"
}
close $out
puts "wh_timing: report $rpt"
if {[llength $cross_bad] > 0} {
  puts "wh_timing: FAILED, [llength $cross_bad] paths between the clocks bypass the common cells"
  exit 1
}
puts "wh_timing: done"
