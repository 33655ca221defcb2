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
