# Pieces inside a remainder become ports, so that the flow can place what is left
set boxes [lmap module $::env(SYNTH_BLACKBOXES) { string cat t:$module }]
expose -evert {*}$boxes
if { [llength [tee -q -s result.string select -list {*}$boxes]] } {
  error "pieces left inside $::env(DESIGN_NAME)"
}

# The clock and reset pins of a removed piece would become outputs, so they are
# dropped
delete -port $::env(DESIGN_NAME)/w:*.clk $::env(DESIGN_NAME)/w:*.rst_n
