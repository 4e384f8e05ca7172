# Layout checks of make pnr, run by the flow's `run` target after its final stage.
#
# Reads 6_final.odb with the parasitics the final stage extracted (6_final.spef) and
# writes $REPORTS_DIR/wh_signoff.rpt. Its first line is the summary of the unit, one line:
#   summary <design>: unrouted N, DRC N, setup WC S BC S ps, hold WC S BC S ps,
#   port hold in WC S BC S out WC S BC S ps, parasitics extracted: pass
# (pass or fail), followed by one line per check and the worst paths. The checks: signal
# nets without wires, the detailed router's DRC violations (5_route_drc.rpt), the worst
# setup and hold slack at the slow (WC) and fast (BC) corners with the extracted
# parasitics, and the worst hold slack from an input port and to an output port at each
# corner (the SDC's minimum port delays). A check whose input is missing (the DRC report,
# the extracted parasitics, a corner or port side without a constrained path) is written
# as "missing" and fails. It prints
# "wh_signoff: pass" only when every check ran and passed; otherwise "wh_signoff: fail".

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set ok 1
set lines {}

proc wh_line {text} {
  lappend ::lines $text
  puts "wh_signoff: $text"
}

# Parasitics: those the final stage extracted. Without them the slack below is from
# global-routing estimates, which is no sign-off: the figures are still given, and the
# check fails.
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  set parasitics "extracted"
} else {
  estimate_parasitics -global_routing
  set parasitics "missing (estimated from global routing)"
  set ok 0
}
wh_line "parasitics $parasitics"

# Signal nets with two or more connections and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
wh_line "unrouted signal nets $unrouted"
if {$unrouted > 0} {
  set ok 0
}

# The router writes one "violation type" entry per remaining violation
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  wh_line "router DRC report missing: $drc_file"
  set drc "missing"
  set ok 0
} else {
  set fh [open $drc_file r]
  set drc [regexp -all -line {^\s*violation type} [read $fh]]
  close $fh
  wh_line "router DRC violations $drc"
  if {$drc > 0} {
    set ok 0
  }
}

foreach scene {WC BC} {
  foreach {kind delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1]
    if {[llength $ends] == 0} {
      wh_line "$scene worst $kind slack missing (no constrained path)"
      set slack($scene,$kind) "missing"
      set ok 0
      continue
    }
    # Path slack is in the timer's internal unit (seconds); the report gives ps
    set value [sta::time_sta_ui [[lindex $ends 0] slack]]
    set slack($scene,$kind) [format %+.1f $value]
    wh_line "$scene worst $kind slack $slack($scene,$kind) ps"
    if {$value < 0} {
      set ok 0
    }
  }
}

# Hold at the ports, with the SDC's minimum port delays: the worst hold path from an input
# port and the worst to an output port at each corner. Such a path always exists (every
# unit has inputs that reach a register and registers that drive an output); none found
# means that the minimum delays are missing, and the check fails.
set port_sel(in) [list -from [all_inputs -no_clocks]]
set port_sel(out) [list -to [all_outputs]]
set port_ends {}
foreach scene {WC BC} {
  foreach side {in out} {
    set ends [find_timing_paths -path_delay min -scenes $scene {*}$port_sel($side) \
      -group_path_count 1]
    if {[llength $ends] == 0} {
      wh_line "$scene worst hold slack at the $side ports missing (no constrained path)"
      set slack($scene,hold_$side) "missing"
      set ok 0
      continue
    }
    set end [lindex $ends 0]
    set value [sta::time_sta_ui [$end slack]]
    set slack($scene,hold_$side) [format %+.1f $value]
    set from [get_full_name [[[$end path] start_path] pin]]
    wh_line "$scene worst hold slack at the $side ports $slack($scene,hold_$side) ps\
 ($from -> [get_full_name [$end pin]])"
    lappend port_ends $scene $side
    if {$value < 0} {
      set ok 0
    }
  }
}

set result [expr {$ok ? {pass} : {fail}}]
set summary [format "summary %s: unrouted %s, DRC %s, setup WC %s BC %s ps, hold WC %s BC %s ps,\
  port hold in WC %s BC %s out WC %s BC %s ps, parasitics %s: %s" $::env(DESIGN_NAME) \
  $unrouted $drc $slack(WC,setup) $slack(BC,setup) $slack(WC,hold) $slack(BC,hold) \
  $slack(WC,hold_in) $slack(BC,hold_in) $slack(WC,hold_out) $slack(BC,hold_out) \
  $parasitics $result]
set rpt $::env(REPORTS_DIR)/wh_signoff.rpt
set out [open $rpt w]
puts $out $summary
foreach line $lines {
  puts $out $line
}
close $out
foreach scene {WC BC} {
  report_checks -path_delay min_max -scenes $scene -fields {fanout} -digits 1 >> $rpt
}
foreach {scene side} $port_ends {
  report_checks -path_delay min -scenes $scene {*}$port_sel($side) -fields {fanout} \
    -digits 1 >> $rpt
}
puts "wh_signoff: $summary"
puts "wh_signoff: $result"
