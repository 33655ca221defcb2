module thb_lane_results
  import thb_lane_pkg::*;
#(
    parameter thb_lane_cfg_t CFG = THB_LANE_CFG_DEFAULT
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  thb_lane_walk_req_t                                        walk_req,
    output logic                                                      walk_done,
    input  logic               [    MAX_LANES-1:0]                    fail_to,
    input  logic               [    MAX_LANES-1:0]                    fail_from,
    input  logic               [    MAX_LANES-1:0]                    pass,
    input  logic               [   MAX_GROUPS-1:0][   CODE_WIDTH-1:0] codes,
    input  logic               [ MAX_CHANNELS-1:0][MAX_TAP_WIDTH-1:0] reset_tap,
    input  logic               [  MAX_TAP_WIDTH:0]                    min_eye,
    output logic                                                      tap_valid,
    output logic                                                      tap_write,
    output logic               [   LANE_WIDTH-1:0]                    tap_lane,
    output logic               [MAX_TAP_WIDTH-1:0]                    tap_value,
    output logic                                                      fail_valid,
    output logic               [   LANE_WIDTH-1:0]                    fail_lane,
    output logic                                                      read_valid,
    output thb_lane_result_t                                          read_result
);

endmodule
