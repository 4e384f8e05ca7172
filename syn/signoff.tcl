# Layout checks of make pnr, run by the flow's `run` target after its final stage.
#
# Reads 6_final.odb with the parasitics the final stage extracted (6_final.spef) and
# writes $REPORTS_DIR/wh_signoff.rpt: nets without wires, the detailed router's DRC
# violations (5_route_drc.rpt), and the worst setup and hold slack at the slow (WC) and
# fast (BC) corners. It prints "wh_signoff: pass" only when every signal net is routed,
# the router left no violation and no slack is negative; otherwise "wh_signoff: fail".

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
} else {
  estimate_parasitics -global_routing
}

set rpt $::env(REPORTS_DIR)/wh_signoff.rpt
set out [open $rpt w]
set ok 1

proc wh_line {out text} {
  puts $out $text
  puts "wh_signoff: $text"
}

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
wh_line $out "unrouted signal nets $unrouted"
if {$unrouted > 0} {
  set ok 0
}

# The router writes one "violation type" entry per remaining violation
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  wh_line $out "router DRC report missing: $drc_file"
  set ok 0
} else {
  set fh [open $drc_file r]
  set violations [regexp -all -line {^\s*violation type} [read $fh]]
  close $fh
  wh_line $out "router DRC violations $violations"
  if {$violations > 0} {
    set ok 0
  }
}

foreach scene {WC BC} {
  foreach {kind delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1]
    if {[llength $ends] == 0} {
      wh_line $out "$scene worst $kind slack none (no constrained path)"
      set ok 0
      continue
    }
    # Path slack is in the timer's internal unit (seconds); the report gives ps
    set slack [sta::time_sta_ui [[lindex $ends 0] slack]]
    wh_line $out "$scene worst $kind slack [format %.1f $slack] ps"
    if {$slack < 0} {
      set ok 0
    }
  }
}
close $out
foreach scene {WC BC} {
  report_checks -path_delay min_max -scenes $scene -fields {fanout} -digits 1 >> $rpt
}
puts "wh_signoff: [expr {$ok ? {pass} : {fail}}]"
