bind thb_lane_scan thb_lane_port_monitor u_port_monitor (
    .clk     (clk),
    .rst_n   (rst_n),
    .rcfg    (rcfg),
    .scan_req(scan_req),
    .scan_rsp(scan_rsp),
    .wsp     (wsp)
);

bind thb_lane_top thb_lane_arm_monitor u_arm_monitor (
    .clk         (clk),
    .rst_n       (rst_n),
    .apb_req     (apb_req),
    .apb_rsp     (apb_rsp),
    .rcfg        (rcfg),
    .cmd         (cmd),
    .command_done(command_done),
    .scan_req    (scan_req),
    .scan_rsp    (scan_rsp)
);
