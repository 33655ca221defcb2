# controller clock, 425 MHz
create_clock -name clk -period 2353 [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

# The neighbours' registers sit on a tree like ours, so port delays are taken from a virtual clock.
# It is ideal in synthesis, and layout gives it the arrival of clk at the registers once the tree is built.
create_clock -name clk_io -period 2353
set_clock_uncertainty 60 [get_clocks clk_io]

# port budgets, separate late and early figures
set_input_delay -clock clk_io -max 800 [all_inputs -no_clocks]
set_input_delay -clock clk_io -min 40 [all_inputs -no_clocks]
set_output_delay -clock clk_io -max 800 [all_outputs]
set_output_delay -clock clk_io -min 40 [all_outputs]
set_load 2 [all_outputs]

# rst_n comes from the integrator's synchronizer on clk. Its 37,000 loads have no buffer tree in
# synthesis, so it is timed only in layout (TIME_RESET set), where recovery and removal are checked.
if {![info exists ::env(TIME_RESET)]} {
  set_false_path -from [get_ports rst_n]
}
