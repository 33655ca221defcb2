# controller clock, 425 MHz
create_clock -name clk -period 2353 [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

# port budgets, separate late and early figures
set_input_delay -clock clk -max 800 [all_inputs -no_clocks]
set_input_delay -clock clk -min 40 [all_inputs -no_clocks]
set_output_delay -clock clk -max 800 [all_outputs]
set_output_delay -clock clk -min 40 [all_outputs]
set_load 2 [all_outputs]

# rst_n comes from the integrator's synchronizer on clk. Its 37,000 loads have no buffer tree in
# synthesis, so it is timed only in layout (TIME_RESET set), where recovery and removal are checked.
if {![info exists ::env(TIME_RESET)]} {
  set_false_path -from [get_ports rst_n]
}
