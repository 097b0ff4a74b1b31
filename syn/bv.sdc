# One clock for the whole unit, in picoseconds as the ASAP7 libraries are
set clk_period 2500
set io_max 625
set io_min 50

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets
# Every input and output gets a quarter of the period for the logic outside the
# unit, and a 50 ps minimum so that hold is checked across the boundary.
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $io_max $inputs
set_input_delay -clock clk -min $io_min $inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# At the top level the reset pins feed only the reset synchronizers, which assert
# asynchronously and release through two flops, so these paths are not timed.
if {[current_design] == "bv_top"} {
  set_false_path -from [get_ports {rst_n axi_rst_n}]
}
