# Slow-corner timing after synthesis and floorplan sizing, before placement.
# Only the clk group to register data pins and outputs is timed, because the reset
# nets are not buffered until placement.
set endpoints [concat [all_registers -data_pins] [all_outputs]]
set rpt $::env(REPORTS_DIR)/2_bv_synth_timing.rpt
report_checks -path_delay max -scenes WC -to $endpoints -path_group clk \
  -group_path_count 10 -endpoint_path_count 1 -format end > $rpt
report_checks -path_delay max -scenes WC -to $endpoints -path_group clk \
  -fields {fanout} >> $rpt
set worst [lindex [find_timing_paths -path_delay max -scenes WC -to $endpoints \
  -path_group clk -sort_by_slack] 0]
set out [open $rpt a]
puts $out [format "WC worst setup slack, data pins and outputs: %.1f ps" \
  [sta::time_sta_ui [$worst slack]]]
close $out
