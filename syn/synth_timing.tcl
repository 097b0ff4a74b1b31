# Slow-corner timing after synthesis and floorplan, before placement.
# Only the clk group to register data pins and outputs is timed, because the reset
# nets are not buffered until placement.
set data_pins [all_registers -data_pins]
set endpoints [concat $data_pins [all_outputs]]
set rpt $::env(REPORTS_DIR)/2_bv_synth_timing.rpt
report_checks -path_delay max -scenes WC -to $endpoints -path_group clk \
  -group_path_count 10 -endpoint_path_count 1 -format end > $rpt
report_checks -path_delay max -scenes WC -to $endpoints -path_group clk \
  -fields {fanout} >> $rpt

proc worst_setup { pins } {
  set path [lindex [find_timing_paths -path_delay max -scenes WC -to $pins \
    -path_group clk -sort_by_slack] 0]
  if { $path == "" } {
    return "none"
  }
  return [format "%.1f ps" [sta::time_sta_ui [$path slack]]]
}

# Worst slack into each instance below the top
set groups [dict create]
foreach pin $data_pins {
  set name [file dirname [get_full_name $pin]]
  set slash [string first / $name]
  if { $slash > 0 } {
    dict lappend groups [string range $name 0 [expr { $slash - 1 }]] $pin
  }
}
set out [open $rpt a]
foreach instance [lsort [dict keys $groups]] {
  puts $out "WC worst setup slack into $instance: [worst_setup [dict get $groups $instance]]"
}
puts $out "WC worst setup slack, data pins and outputs: [worst_setup $endpoints]"
close $out
