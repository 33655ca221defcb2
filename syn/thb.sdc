# controller clock, 425 MHz
create_clock -name clk -period 2353 [get_ports clk]

# Jitter is part of the setup figure only, because a hold check launches and captures on the same
# edge. The hold figure is the margin for the skew that layout cannot see.
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# The neighbours' registers sit on the same tree as ours, so in layout the port delays count from
# the arrival of clk at the register behind PREADY, at each corner. The tree's insertion delay nearly
# doubles from the fast to the slow corner, and a virtual clock with one latency for both corners
# charged that spread to every port path. Synthesis has an ideal clock, and a virtual clock stands in
# for the register there.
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

# rst_n comes from the integrator's synchronizer on clk. Its 53,000 loads have no buffer tree in
# synthesis, so it is timed only in layout, where recovery and removal are checked.
if {![info exists ::env(SDC_LAYOUT)]} {
  set_false_path -from [get_ports rst_n]
}
