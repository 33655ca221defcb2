# controller clock, 425 MHz
create_clock -name clk -period 2353 [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

# port budgets, separate late and early figures
set_input_delay -clock clk -max 800 [all_inputs -no_clocks]
set_input_delay -clock clk -min 40 [all_inputs -no_clocks]
set_output_delay -clock clk -max 800 [all_outputs]
set_output_delay -clock clk -min 40 [all_outputs]
set_load 2 [all_outputs]

# rst_n is synchronized by the integrator and gets its buffer tree in layout, so it is not timed before placement
set_false_path -from [get_ports rst_n]
