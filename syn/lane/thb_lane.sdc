# sequencer clock, 425 MHz like the controller beside it
create_clock -name clk -period 2353 [get_ports clk]

# Jitter is part of the setup figure only, because a hold check launches and captures on the same
# edge. The hold figure is the margin for the skew that layout cannot see.
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# In layout the port delays count from the arrival of clk at the register behind PREADY, because
# the neighbours sit on the same tree. Synthesis has an ideal clock and a virtual clock instead.
if {[info exists ::env(SDC_LAYOUT)]} {
  set port_clock [list -clock clk -reference_pin [get_pins {u_top.u_regs.pready_q$_DFF_PN0_/CLK}]]
} else {
  create_clock -name clk_io -period 2353
  set_clock_uncertainty -setup 60 [get_clocks clk_io]
  set_clock_uncertainty -hold 20 [get_clocks clk_io]
  set port_clock [list -clock clk_io]
}

# port budgets, separate late and early figures
set_input_delay {*}$port_clock -max 800 [all_inputs -no_clocks]
set_input_delay {*}$port_clock -min 40 [all_inputs -no_clocks]
set_output_delay {*}$port_clock -max 800 [all_outputs]
set_output_delay {*}$port_clock -min 40 [all_outputs]
set_load 2 [all_outputs]

# WSO changes after the falling edge of WRCK, which is divided from clk, and settles long before
# the sample point. It enters through the two-flop synchronizer, so it has no single-cycle path.
set_false_path -from [get_ports wso]

# rst_n comes from the integrator's synchronizer on clk. It has no buffer tree in synthesis, so it
# is timed only in layout, where recovery and removal are checked.
if {![info exists ::env(SDC_LAYOUT)]} {
  set_false_path -from [get_ports rst_n]
}
