# Slow-corner timing of the synthesized netlist, before placement

# Recovery and removal checks are left out here because the reset nets have no
# buffer tree until placement, so those checks fail by tens of nanoseconds and
# hide the data paths. They are timed after placement with everything else. The flow
# sources this file inside a procedure, hence the global name.
set ::sta_recovery_removal_checks_enabled 0

set rpt [open $::env(REPORTS_DIR)/1_bv_synth_timing.rpt w]
puts $rpt [format "WC worst setup slack, data paths: %.1f ps" [sta::worst_slack -max -scene WC]]
puts $rpt [format "WC total negative slack: %.1f ps" [sta::total_negative_slack -max -scene WC]]

# Cells and worst setup slack per unit
proc unit_of { name } {
  set name [string map {\\ ""} $name]
  set slash [string first / $name]
  return [expr { $slash > 0 ? [string range $name 0 [expr { $slash - 1 }]] : "(top)" }]
}
set cells [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  dict incr cells [unit_of [$inst getName]]
}
set data_pins [dict create]
foreach pin [all_registers -data_pins] {
  dict lappend data_pins [unit_of [get_full_name $pin]] $pin
}
puts $rpt "\nunit cells worst_setup_ps"
foreach unit [lsort [dict keys $cells]] {
  set slack none
  if { [dict exists $data_pins $unit] } {
    set path [lindex [find_timing_paths -path_delay max -scenes WC \
      -to [dict get $data_pins $unit] -sort_by_slack] 0]
    set slack [format "%.1f" [sta::time_sta_ui [$path slack]]]
  }
  puts $rpt "$unit [dict get $cells $unit] $slack"
}
close $rpt

# Twenty worst paths, then the worst in full
report_checks -path_delay max -scenes WC -group_path_count 20 -endpoint_path_count 1 \
  -format summary >> $::env(REPORTS_DIR)/1_bv_synth_timing.rpt
report_checks -path_delay max -scenes WC -fields {fanout} \
  >> $::env(REPORTS_DIR)/1_bv_synth_timing.rpt
