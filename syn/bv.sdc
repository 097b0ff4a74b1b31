# One clock for the whole unit, in picoseconds as the ASAP7 libraries are
set clk_period 2500
set io_max 625
set io_min 50

# A piece without registers (an operand router or a decoder) has no clock port, so
# its ports are timed against a virtual clock of the same period
set clock_port [get_ports -quiet clk]
if {[llength $clock_port]} {
  create_clock -name clk -period $clk_period $clock_port
} else {
  create_clock -name clk -period $clk_period
}
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets
# Every input and output gets a quarter of the period for the logic outside the
# unit, and 50 ps at least so that hold is checked across the boundary.
# The port delays are taken from the clock pin of one register of the unit, so
# the registers outside see the same clock tree delay as the ones inside. Without
# it every input arrives a whole tree delay early once the clock is propagated,
# and hold repair buffers thousands of paths that meet hold at the top level.
set clock_reference [lindex [all_registers -clock_pins] 0]
set reference [expr {[llength $clock_reference] ? [list -reference_pin $clock_reference] : {}}]
set inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]
set in_max $io_max
set out_max $io_max

# Pieces that sit between registers of their unit
# bv_perm_elem reads only registers of bv_perm (the current micro-op, the step's base
# and one-hot selects, the operand buffers and the viota count), and its results reach
# the push-stage and viota-count registers through one multiplexer. Its input budget is
# the delay of those registers with their fanout, and its output budget the multiplexer
# and the setup time. In make synth-bv_perm these took up to 372 ps and 88 ps, before
# the selects were added. The selects drive only this piece and the SEW field no longer
# enters it, so the other inputs and every output still bound the budgets.
# bv_perm_dec keeps the input budget of bv_perm, whose launch port it decodes, and
# its fields go straight into the entry registers of the unit queue, so its output
# budget is the same multiplexer and setup time (up to 75 ps in make synth-bv_perm).
switch -exact -- [current_design] {
  bv_perm_elem {
    set in_max 400
    set out_max 150
  }
  bv_perm_dec {
    set out_max 150
  }
}

set_input_delay -clock clk {*}$reference -max $in_max $inputs
set_input_delay -clock clk {*}$reference -min $io_min $inputs
set_output_delay -clock clk {*}$reference -max $out_max [all_outputs]
set_output_delay -clock clk {*}$reference -min $io_min [all_outputs]

# At the top level the reset pins feed the reset synchronizers, which sample them
# through two flops, and the port gates, which close as soon as a reset falls and open
# only after the synchronized reset has released, so these paths are not timed.
if {[current_design] == "bv_top"} {
  set_false_path -from [get_ports {rst_n axi_rst_n}]
}
