// The ports of thb_lane_arm_probe, read with the harness while the register file behind it is
// read apart without its own assertions.
module thb_lane_arm_probe
  import thb_lane_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  thb_lane_apb_req_t                        apb_req,
    output thb_lane_apb_rsp_t                        apb_rsp,
    input  thb_lane_status_t                         status,
    input  logic                                     command_done,
    input  thb_lane_err_t         [MAX_CHANNELS-1:0] err_set,
    input  logic                  [MAX_CHANNELS-1:0] training_active,
    input  thb_lane_group_state_t                    group_state,
    input  logic                  [  CODE_WIDTH-1:0] group_code,
    input  logic                                     read_valid,
    input  thb_lane_result_t                         read_result,
    input  logic                  [            31:0] window_rdata,
    output thb_lane_rcfg_t                           rcfg,
    output thb_lane_cmd_t                            cmd,
    output logic                                     armed
);
endmodule
