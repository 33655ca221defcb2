module thb_lane_repair
  import thb_lane_pkg::*;
#(
    parameter thb_lane_cfg_t CFG = THB_LANE_CFG_DEFAULT,
    parameter type scan_req_t = thb_lane_scan_req_t,
    parameter type scan_rsp_t = thb_lane_scan_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input thb_lane_rcfg_t rcfg,
    input thb_lane_step_req_t step_req,
    input thb_lane_repair_op_e op,
    output thb_lane_step_rsp_t step_rsp,
    input logic abort,
    output scan_req_t scan_req,
    input scan_rsp_t scan_rsp,
    output logic buffer_load,
    output logic [CFG.MAX_WDR_BITS-1:0] buffer_load_data,
    input logic [CFG.MAX_WDR_BITS-1:0] buffer_data,
    input logic [CHANNEL_WIDTH-1:0] channel,
    input logic [MAX_LANES-1:0] fail_to,
    input logic [MAX_LANES-1:0] fail_from,
    input logic [MAX_LANES-1:0] train_fail,
    output logic [MAX_GROUPS-1:0][CODE_WIDTH-1:0] codes,
    output logic [MAX_CHANNELS-1:0][MAX_GROUPS-1:0][CODE_WIDTH-1:0] remap,
    output logic repairable,
    output logic hr_program,
    input logic [CHANNEL_WIDTH-1:0] group_channel,
    input logic [GROUP_WIDTH-1:0] group_index,
    output thb_lane_group_state_t group_state,
    output logic [CODE_WIDTH-1:0] group_code
);

endmodule
