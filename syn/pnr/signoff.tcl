# Sign-off figures of the routed unit, one "name value" a line, at each corner.
set summary [open $::env(REPORTS_DIR)/signoff.txt w]
set corners [lmap scene [get_scenes] {get_name $scene}]

# The output hold margin of the repair (scenes.tcl) is no part of the constraints.
foreach corner $corners {
  set_mode $corner
  unset_clock_uncertainty -hold -from [get_clocks clk] -to [get_clocks clk_neighbour]
}
set_mode WC

# SLACK BY CORNER
foreach corner $corners {
  foreach {kind delay} {setup max hold min} {
    set report $::env(REPORTS_DIR)/signoff_${corner}_${kind}.rpt
    report_checks -path_delay $delay -corner $corner -group_path_count 5 -sort_by_slack \
      -format full_clock_expanded -fields {slew capacitance fanout} -digits 1 > $report
    set slack [sta::worst_slack_scene [sta::find_scene $corner] $delay]
    puts $summary "${kind}_slack_$corner [format %.1f [expr {$slack * 1e12}]]"
    set tns [sta::total_negative_slack_scene_cmd [sta::find_scene $corner] $delay]
    puts $summary "${kind}_tns_$corner [format %.1f [expr {$tns * 1e12}]]"
  }
}

# PORT PATHS AND CLOCK TREE
# The worst paths from the inputs and to the outputs show the virtual clock's
# latency that they were timed with at each corner, beside the tree's own
# arrivals.
foreach corner $corners {
  set report $::env(REPORTS_DIR)/signoff_${corner}_ports.rpt
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -from [all_inputs -no_clocks] \
      -format full_clock_expanded -digits 1 >> $report
    report_checks -path_delay $delay -corner $corner -to [all_outputs] \
      -format full_clock_expanded -digits 1 >> $report
  }
  report_clock_latency -corner $corner -digits 1 > $::env(REPORTS_DIR)/signoff_${corner}_latency.rpt
}

# UNROUTED NETS
# A signal net with two or more pins and no wire is counted as unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "unrouted_nets $unrouted"

# AREA
set block [ord::get_db_block]
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [$master getType] eq "ENDCAP"} {
    continue
  }
  incr cells
}
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
puts $summary "cells $cells"
set width [expr {([$die xMax] - [$die xMin]) / double($dbu)}]
set height [expr {([$die yMax] - [$die yMin]) / double($dbu)}]
puts $summary "die_um [format %.1f $width]x[format %.1f $height]"
puts $summary "design_area_um2 [format %.1f [expr {[rsz::design_area] * 1e12}]]"
close $summary
