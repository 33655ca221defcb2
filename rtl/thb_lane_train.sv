module thb_lane_train
  import thb_lane_pkg::*;
#(
    parameter thb_lane_cfg_t CFG = THB_LANE_CFG_DEFAULT,
    parameter type scan_req_t = thb_lane_scan_req_t,
    parameter type scan_rsp_t = thb_lane_scan_rsp_t
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  thb_lane_rcfg_t                            rcfg,
    input  thb_lane_step_req_t                        step_req,
    input  logic                                      read_dir,
    input  logic                                      write_dir,
    output thb_lane_step_rsp_t                        step_rsp,
    input  logic                                      abort,
    output scan_req_t                                 scan_req,
    input  scan_rsp_t                                 scan_rsp,
    output logic                                      buffer_load,
    output logic               [CFG.MAX_WDR_BITS-1:0] buffer_load_data,
    input  logic               [CFG.MAX_WDR_BITS-1:0] buffer_data,
    output logic                                      delay_valid,
    output logic                                      delay_all,
    output logic                                      delay_write,
    output logic               [      LANE_WIDTH-1:0] delay_lane,
    output logic               [   MAX_TAP_WIDTH-1:0] delay_tap,
    output logic                                      check_req,
    output logic                                      check_write,
    input  logic                                      check_ack,
    input  logic               [       MAX_LANES-1:0] check_pass,
    output logic               [    MAX_CHANNELS-1:0] training_active,
    output thb_lane_walk_req_t                        walk_req,
    input  logic                                      walk_done,
    output logic               [       MAX_LANES-1:0] pass,
    input  logic                                      tap_valid,
    input  logic                                      tap_write,
    input  logic               [      LANE_WIDTH-1:0] tap_lane,
    input  logic               [   MAX_TAP_WIDTH-1:0] tap_value,
    input  logic                                      fail_valid,
    input  logic               [      LANE_WIDTH-1:0] fail_lane,
    output logic               [       MAX_LANES-1:0] train_fail
);

endmodule
