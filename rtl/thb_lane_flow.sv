module thb_lane_flow
  import thb_lane_pkg::*;
#(
    parameter thb_lane_cfg_t CFG = THB_LANE_CFG_DEFAULT,
    parameter type scan_req_t = thb_lane_scan_req_t,
    parameter type scan_rsp_t = thb_lane_scan_rsp_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  thb_lane_rcfg_t                          rcfg,
    input  thb_lane_cmd_t                           cmd,
    output thb_lane_status_t                        status,
    output logic                                    command_done,
    output thb_lane_err_t       [ MAX_CHANNELS-1:0] err_set,
    output logic                [CHANNEL_WIDTH-1:0] channel,
    output logic                                    abort,
    output scan_req_t                               scan_req,
    input  scan_rsp_t                               scan_rsp,
    output logic                                    wrck_run,
    input  logic                                    scan_idle,
    input  scan_req_t                               ict_scan_req,
    input  scan_req_t                               repair_scan_req,
    input  scan_req_t                               train_scan_req,
    output thb_lane_step_req_t                      ict_req,
    input  thb_lane_step_rsp_t                      ict_rsp,
    output thb_lane_step_req_t                      repair_req,
    output thb_lane_repair_op_e                     repair_op,
    input  thb_lane_step_rsp_t                      repair_rsp,
    input  logic                                    repairable,
    input  logic                                    hr_program,
    output thb_lane_step_req_t                      train_req,
    output logic                                    train_read,
    output logic                                    train_write,
    input  thb_lane_step_rsp_t                      train_rsp,
    output thb_lane_walk_req_t                      walk_req,
    input  logic                                    walk_done,
    input  thb_lane_walk_req_t                      ict_walk_req,
    input  thb_lane_walk_req_t                      train_walk_req,
    input  logic                                    lane_read,
    input  logic                [CHANNEL_WIDTH-1:0] lane_channel,
    input  logic                [   LANE_WIDTH-1:0] lane_index
);

endmodule
