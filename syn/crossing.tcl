# Reset-domain crossing check of the flattened bv_top, sourced by elab.tcl

set ff_types {$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre}
set ff_stop "-$ff_types,\$memwr_v2"
set ff_async "+\$aldff,\$aldffe\[ALOAD\]:+\$adff,\$adffe\[ARST\]:+\$dffsr,\$dffsre\[SET,CLR\]"
set ff_sinks "+$ff_types\[D,EN,SRST\]:+\$memwr_v2\[EN,ADDR,DATA\]"

# Text that a Yosys command prints
proc crossing_output {args} {
  set handle [file tempfile path]
  close $handle
  tee -q -o $path {*}$args
  set handle [open $path]
  set text [read $handle]
  close $handle
  file delete $path
  return $text
}

proc crossing_count {selection} {
  return [lindex [crossing_output select -count {*}$selection] 0]
}

# A clocked read port would be a state element that the cones below walk through
if {[crossing_count {t:$memrd_v2 r:CLK_ENABLE=1 %i}] != 0} {
  error "crossing: clocked memory read ports are not handled"
}

set ff_list [split $ff_types ,]
select -set ffs t:[lindex $ff_list 0]
foreach type [lrange $ff_list 1 end] {
  select -set ffs @ffs t:$type %u
}

# Nets that each reset changes asynchronously: the reset input, then the outputs of the
# flops whose asynchronous reset or load it reaches through logic. Their logic cones end
# at the next flop.
foreach {domain port} {core rst_n bus axi_rst_n} {
  select -set async_$domain w:$port
  set last 0
  while 1 {
    select -set cone_$domain @async_$domain %co*:$ff_stop
    select -set async_$domain @async_$domain @cone_$domain %co1:$ff_async @ffs %i \
      %co1:+$ff_types\[Q\] w:* %i %u
    set count [crossing_count @async_$domain]
    if {$count == $last} break
    set last $count
  }
}

# Domains, by the internal reset that reaches each flop's asynchronous reset. Every flop
# that one reset alone does not reset (the other domain, the owed-translation flag, flops
# and memory write ports without a reset) may see that reset only at clock edges. The
# synchronizer chains (sync_q) sample their reset input by design and are left out.
select -set state @ffs t:\$memwr_v2 %u c:*.sync_q %d
foreach {domain sync} {core u_rst_sync_core bus u_rst_sync_axi} {
  select -set reset_$domain c:*$sync.sync_q %co1:+$ff_types\[Q\] w:* %i %co*:$ff_stop \
    %co1:$ff_async @state %i
  if {[crossing_count @reset_$domain] == 0} {
    error "crossing: $sync resets no flop"
  }
  select -set state_$domain @state @reset_$domain %d
}

# Report: every flop or memory write port that a reset alone does not reset, with a net
# that this reset changes asynchronously in the cone of its data or enable inputs
set build [file rootname [file tail $::env(ELAB_F)]]
set failed 0
foreach {domain label} {
  core "flops that rst_n alone does not reset and that see it change asynchronously"
  bus "flops that axi_rst_n alone does not reset and that see it change asynchronously"
} {
  select -set hits @cone_$domain %co1:$ff_sinks @state_$domain %i
  set dump [crossing_output dump @hits]
  set names {}
  foreach {- type name} [regexp -all -inline -line {^\s*cell (\S+) (\S+)$} $dump] {
    if {$type == {$memwr_v2}} {
      continue
    }
    lappend names [regsub {^\$driver\$} $name {}]
  }
  foreach {- memory} [regexp -all -inline -line {parameter \\MEMID "[\\]*([^"]+)"} $dump] {
    lappend names "$memory (memory write)"
  }
  set names [lsort -unique $names]
  puts "crossing ($build): $label: [llength $names]"
  foreach name $names {
    puts "  $name"
  }
  if {[llength $names] != 0} {
    set failed 1
  }
}
if {$failed} {
  error "crossing: reset-domain crossing found"
}
