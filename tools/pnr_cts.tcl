# Port delays are on the virtual clock clk_io. From the clock tree on, its source latency follows the
# arrival of clk at the registers, and the setting is kept in the layout for the later steps.
align_virtual_clocks -follow
