module thb_lane_ict
  import thb_lane_pkg::*;
#(
    parameter thb_lane_cfg_t CFG = THB_LANE_CFG_DEFAULT,
    parameter type scan_req_t = thb_lane_scan_req_t,
    parameter type scan_rsp_t = thb_lane_scan_rsp_t
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  thb_lane_rcfg_t                                            rcfg,
    input  thb_lane_step_req_t                                        step_req,
    output thb_lane_step_rsp_t                                        step_rsp,
    input  logic                                                      abort,
    input  logic               [      MAX_GROUPS-1:0][CODE_WIDTH-1:0] codes,
    output scan_req_t                                                 scan_req,
    input  scan_rsp_t                                                 scan_rsp,
    output logic                                                      buffer_load,
    output logic               [CFG.MAX_WDR_BITS-1:0]                 buffer_load_data,
    input  logic               [CFG.MAX_WDR_BITS-1:0]                 buffer_data,
    output logic                                                      drive_en,
    output logic                                                      drive_req,
    output logic               [       MAX_LANES-1:0]                 drive_data,
    input  logic                                                      drive_ack,
    output logic                                                      sample_req,
    input  logic                                                      sample_ack,
    input  logic               [       MAX_LANES-1:0]                 sample_data,
    output logic               [       MAX_LANES-1:0]                 fail_to,
    output logic               [       MAX_LANES-1:0]                 fail_from,
    output thb_lane_walk_req_t                                        walk_req,
    input  logic                                                      walk_done
);

endmodule
