rtl/thb_pkg.sv
rtl/thb_ram_1r1w.sv
rtl/thb_axi_fe.sv
rtl/thb_sched.sv
rtl/thb_timing.sv
rtl/thb_refresh.sv
rtl/thb_cmd_path.sv
rtl/thb_ecc.sv
rtl/thb_regs.sv
rtl/thb_top.sv
