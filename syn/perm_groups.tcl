# Worst setup slack per register group and at the outputs of one bv_perm submodule
foreach lib [glob $::env(LIB_DIR)/*RVT_SS*] { read_liberty $lib }
read_verilog $::env(RESULTS)/1_2_yosys.v
link_design $::env(DESIGN)
read_sdc $::env(RESULTS)/1_synth.sdc
set ::sta_recovery_removal_checks_enabled 0

# Registers are grouped by the name before the bit index; unnamed ones go together
set groups [dict create]
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  regexp {^[^\[$]+} $name stem
  if {[string index $stem 0] == "_"} { set stem "(unnamed)" }
  dict lappend groups $stem $cell
}

proc worst { pins } {
  set path [lindex [find_timing_paths -path_delay max -to $pins -sort_by_slack] 0]
  if { $path == "" } { return none }
  return [format "%.1f" [sta::time_sta_ui [$path slack]]]
}

puts "endpoint_group worst_setup_ps"
foreach stem [lsort [dict keys $groups]] {
  set pins [get_pins -of_objects [dict get $groups $stem] -filter "direction == input"]
  puts "$stem [worst $pins]"
}
puts "(outputs) [worst [all_outputs]]"
