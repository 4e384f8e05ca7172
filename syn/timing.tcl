# Static timing of a synthesized netlist (make synth), run by the flow's `run` target so
# that the flow's environment (libraries, corners, results folder) is set.
#
# Reads 1_synth.odb and the SDC, and writes $REPORTS_DIR/wh_timing.rpt: worst setup slack
# per clock at the slow corner (WC), cell count and area, and the worst paths of each path
# group with their logic depth. Before placement there are no wires and no buffer trees:
# a net's delay is that of its driver into the pin loads it has.
# The last line printed is "wh_timing: done"; the Makefile fails without it.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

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
puts "wh_timing: done"
