// top: thb_lane_tb
+incdir+dv/lane
rtl/models/fakeregfile_128x64.sv
rtl/models/fakeregfile_32x46.sv
rtl/models/fakeregfile_64x64.sv
rtl/thb_lane_pkg.sv
rtl/thb_sync.sv
rtl/thb_ram_1r1w.sv
rtl/thb_lane_scan.sv
rtl/thb_lane_scan_buffer.sv
rtl/thb_lane_regs.sv
rtl/thb_lane_flow.sv
rtl/thb_lane_ict.sv
rtl/thb_lane_repair.sv
rtl/thb_lane_train.sv
rtl/thb_lane_results.sv
rtl/thb_lane_top.sv
dv/sva/thb_lane_port_monitor.sv
dv/sva/thb_lane_arm_monitor.sv
dv/sva/thb_lane_bind.sv
dv/lane/thb_lane_env_pkg.sv
dv/lane/thb_lane_ref_pkg.sv
dv/lane/thb_lane_wrapper_model.sv
dv/lane/thb_lane_phy_model.sv
dv/lane/thb_lane_phy_checker.sv
dv/lane/thb_lane_port_checker.sv
dv/lane/thb_lane_tb.sv
