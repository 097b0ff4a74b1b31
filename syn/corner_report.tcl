# Figures per corner for scripts/pnr_check.sh, run after global and final routing
set block [ord::get_db_block]

# Stage
# The same hook runs after global routing, where no net has wires yet.
set detailed 0
foreach net [$block getNets] {
  if { [$net getWire] != "NULL" } {
    set detailed 1
    break
  }
}
set stage [expr { $detailed ? "6" : "5_1" }]
set summary [open $::env(REPORTS_DIR)/${stage}_bv_summary.rpt w]

# Cells and area
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP ENDCAP_PRE ENDCAP_POST} } {
    continue
  }
  incr cells
  set area [expr { $area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]] }]
}
puts $summary "cells $cells"
puts $summary [format "area_um2 %.1f" $area]

# Slack per corner
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set ws [sta::worst_slack $min_max -scene $corner]
    set tns [sta::total_negative_slack $min_max -scene $corner]
    puts $summary [format "%s_%s_ws %.1f" $corner $check $ws]
    puts $summary [format "%s_%s_tns %.1f" $corner $check $tns]
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} || [$net isSpecial] } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
if { $detailed } {
  puts $summary "unrouted $unrouted"
}
close $summary

# Worst paths per corner
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 5 -endpoint_path_count 1 \
    -fields {fanout} -format full > $::env(REPORTS_DIR)/${stage}_${corner}_setup_paths.rpt
  report_checks -path_delay min -scenes $corner -group_path_count 5 -endpoint_path_count 1 \
    -format full > $::env(REPORTS_DIR)/${stage}_${corner}_hold_paths.rpt
}
