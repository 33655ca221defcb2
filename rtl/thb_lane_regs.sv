module thb_lane_regs
  import thb_lane_pkg::*;
#(
    parameter thb_lane_cfg_t CFG = THB_LANE_CFG_DEFAULT,
    parameter type apb_req_t = thb_lane_apb_req_t,
    parameter type apb_rsp_t = thb_lane_apb_rsp_t
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  apb_req_t                                        apb_req,
    output apb_rsp_t                                        apb_rsp,
    output thb_lane_rcfg_t                                  rcfg,
    output thb_lane_cmd_t                                   cmd,
    input  thb_lane_status_t                                status,
    input  logic                                            command_done,
    input  thb_lane_err_t         [       MAX_CHANNELS-1:0] err_set,
    input  logic                  [       MAX_CHANNELS-1:0] training_active,
    output logic                  [      CHANNEL_WIDTH-1:0] group_channel,
    output logic                  [        GROUP_WIDTH-1:0] group_index,
    input  thb_lane_group_state_t                           group_state,
    input  logic                  [         CODE_WIDTH-1:0] group_code,
    output logic                                            lane_read,
    output logic                  [      CHANNEL_WIDTH-1:0] lane_channel,
    output logic                  [         LANE_WIDTH-1:0] lane_index,
    input  logic                                            read_valid,
    input  thb_lane_result_t                                read_result,
    output logic                                            window_write,
    output logic                  [ WINDOW_INDEX_WIDTH-1:0] window_index,
    output logic                  [LANE_APB_DATA_WIDTH-1:0] window_wdata,
    input  logic                  [LANE_APB_DATA_WIDTH-1:0] window_rdata,
    output logic                                            irq
);

endmodule
