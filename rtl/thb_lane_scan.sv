module thb_lane_scan
  import thb_lane_pkg::*;
#(
    parameter thb_lane_cfg_t CFG = THB_LANE_CFG_DEFAULT,
    parameter type scan_req_t = thb_lane_scan_req_t,
    parameter type scan_rsp_t = thb_lane_scan_rsp_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  thb_lane_rcfg_t                     rcfg,
    input  logic                               run,
    input  scan_req_t                          scan_req,
    output scan_rsp_t                          scan_rsp,
    output logic                               idle,
    output logic                               buffer_start,
    output logic           [WDR_LEN_WIDTH-1:0] buffer_length,
    output logic                               buffer_shift,
    output logic                               buffer_shift_in,
    input  logic                               buffer_first,
    output thb_lane_wsp_t                      wsp,
    input  logic                               wso
);

endmodule
