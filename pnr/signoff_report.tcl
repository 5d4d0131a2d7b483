# Runs at the end of the flow's final report, with the extracted parasitics
# read and the clocks propagated, and writes the figures that the report
# reader checks, one per line.
set report_file [file join $::env(REPORTS_DIR) signoff.rpt]
set drc_file [file join $::env(REPORTS_DIR) signoff_drc.rpt]
set constraint_file [file join $::env(REPORTS_DIR) signoff_constraints.rpt]
set block [ord::get_db_block]

# die size in um
set die [$block getDieArea]
set die_width [ord::dbu_to_microns [$die dx]]
set die_height [ord::dbu_to_microns [$die dy]]

# cells and macros
set cell_count 0
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macro_count
  } elseif { [$master isCore] && ![$master isFiller] && [$master getType] ne "CORE_WELLTAP" } {
    incr cell_count
  }
}

# signal nets with two or more pins, and those of them with wires
set net_count 0
set routed_count 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr net_count
  if { [$net getWire] ne "NULL" } {
    incr routed_count
  }
}

# opens and dangling wires, which a net with a wire can still have
source $::env(WIRING_CHECK_TCL)
set wiring_faults [wiring_faults]

# the router's own rule check of the finished layout
file delete -force $drc_file
drt::check_drc -output_file $drc_file

set out [open $report_file w]
puts $out "design $::env(DESIGN_NAME)"
puts $out [format "die %.2f %.2f" $die_width $die_height]
puts $out "cells $cell_count"
puts $out "macros $macro_count"
puts $out "nets $net_count"
puts $out "routed nets $routed_count"
puts $out "wiring faults $wiring_faults"
puts $out "drc report $drc_file"
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set wns [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
    set tns [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $min_max]]
    puts $out [format "%s %s wns %.1f tns %.1f" $check $corner $wns $tns]
  }
}

# clocks of the final constraints, period in ps
foreach clock [all_clocks] {
  puts $out [format "clock %s period %.1f" [get_property $clock name] [get_property $clock period]]
}

# Gaps in the final constraints are checked after the slacks, so that the
# warnings of the timing update stay out of the file. check_setup returns 1
# when it finds none.
file delete -force $constraint_file
set constraints_clean [check_setup -verbose > $constraint_file]
puts $out "constraint check [expr { $constraints_clean ? "clean" : "gaps" }]"
puts $out "constraint report $constraint_file"
close $out

# the worst path of each kind and corner, for the reader of the log
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -format full_clock_expanded
  report_checks -path_delay min -scenes $corner -format full_clock_expanded
}
