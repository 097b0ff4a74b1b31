# Slow-corner timing of the whole default build, linked from the block netlists

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
foreach netlist $::env(NETLISTS) {
  read_verilog $netlist
}
link_design bv_top
read_sdc $::env(SDC_FILE)

# Recovery and removal checks are left out, as after unit synthesis, because the
# reset nets have no buffer tree before placement.
set ::sta_recovery_removal_checks_enabled 0

# Reset tree
# Before placement each synchronized reset drives the reset and enable logic of every
# unit through one cell, which puts tens of nanoseconds of slew on it. A unit run
# sees its reset as an ideal port instead. Paths from the synchronizers are therefore
# reported on their own line and then cut; they are timed after placement, when the
# reset tree exists.
set reset_syncs [get_cells u_rst_sync_*]
if { [llength $reset_syncs] == 0 } {
  error "no reset synchronizer registers in bv_top"
}
set reset_path [lindex [find_timing_paths -path_delay max -from $reset_syncs -sort_by_slack] 0]
set reset_slack [sta::time_sta_ui [$reset_path slack]]
set reset_end [get_full_name [$reset_path pin]]
set_false_path -from $reset_syncs

set rpt [open $::env(REPORT) w]
puts $rpt "bv_top, units synthesized as blocks and linked in OpenSTA, no wire load"
puts $rpt [format "WC worst setup slack from the reset synchronizers (no reset tree): %.1f ps to %s" \
  $reset_slack $reset_end]
puts $rpt [format "WC worst setup slack, data paths: %.1f ps" [sta::worst_slack -max]]
puts $rpt [format "WC total negative slack: %.1f ps" [sta::total_negative_slack -max]]

# Cells and worst setup slack per unit instance
# A unit that links with no cells means a block netlist went missing.
proc instance_of { name } {
  set slash [string first / $name]
  return [expr { $slash > 0 ? [string range $name 0 [expr { $slash - 1 }]] : "(top)" }]
}
set cells [dict create]
foreach cell [get_cells -hierarchical -filter "is_hierarchical == 0" *] {
  dict incr cells [instance_of [get_full_name $cell]]
}
set data_pins [dict create]
foreach pin [all_registers -data_pins] {
  dict lappend data_pins [instance_of [get_full_name $pin]] $pin
}
set modules [dict create (top) bv_top]
foreach block [get_cells *] {
  if { [get_property $block is_hierarchical] } {
    dict set modules [get_full_name $block] [get_property $block ref_name]
  }
}
foreach unit $::env(UNITS) {
  if { [lsearch -exact [dict values $modules] $unit] < 0 } {
    error "$unit is not instantiated in bv_top"
  }
}

proc worst { pins } {
  set path [lindex [find_timing_paths -path_delay max -to $pins -sort_by_slack] 0]
  if { $path == "" } {
    return none
  }
  return [format "%.1f" [sta::time_sta_ui [$path slack]]]
}

puts $rpt "\nunit instance cells worst_setup_ps"
set total 0
foreach instance [lsort [dict keys $modules]] {
  if { ![dict exists $cells $instance] } {
    error "[dict get $modules $instance] ($instance) has no cells"
  }
  set slack none
  if { [dict exists $data_pins $instance] } {
    set slack [worst [dict get $data_pins $instance]]
  }
  set count [dict get $cells $instance]
  incr total $count
  puts $rpt "[dict get $modules $instance] $instance $count $slack"
}
puts $rpt "(outputs) - - [worst [all_outputs]]"
puts $rpt "total - $total -"
close $rpt

# Worst path into each unit, twenty worst paths, then the worst in full
foreach instance [lsort [dict keys $data_pins]] {
  report_checks -path_delay max -to [dict get $data_pins $instance] -format summary \
    >> $::env(REPORT)
}
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format summary >> $::env(REPORT)
report_checks -path_delay max -fields {fanout} >> $::env(REPORT)

# Worst path into each unit in full, to show how much of a path between units lies in each
foreach instance [lsort [dict keys $data_pins]] {
  report_checks -path_delay max -to [dict get $data_pins $instance] -fields {fanout} \
    >> $::env(REPORT)
}
