// The register file at formal size, with the arm flag brought out.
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

  localparam thb_lane_cfg_t CFG = '{
      NUM_CHANNELS: 1,
      MAX_WDR_BITS: MIN_WDR_BITS,
      TAP_WIDTH: MIN_TAP_WIDTH,
      LANE_MAP: MAP_TEST
  };

  logic [     CHANNEL_WIDTH-1:0] group_channel;
  logic [       GROUP_WIDTH-1:0] group_index;
  logic                          lane_read;
  logic [     CHANNEL_WIDTH-1:0] lane_channel;
  logic [        LANE_WIDTH-1:0] lane_index;
  logic                          window_write;
  logic [WINDOW_INDEX_WIDTH-1:0] window_index;
  logic [                  31:0] window_wdata;
  logic                          irq;

  thb_lane_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_req        (apb_req),
      .apb_rsp        (apb_rsp),
      .rcfg           (rcfg),
      .cmd            (cmd),
      .status         (status),
      .command_done   (command_done),
      .err_set        (err_set),
      .training_active(training_active),
      .group_channel  (group_channel),
      .group_index    (group_index),
      .group_state    (group_state),
      .group_code     (group_code),
      .lane_read      (lane_read),
      .lane_channel   (lane_channel),
      .lane_index     (lane_index),
      .read_valid     (read_valid),
      .read_result    (read_result),
      .window_write   (window_write),
      .window_index   (window_index),
      .window_wdata   (window_wdata),
      .window_rdata   (window_rdata),
      .irq            (irq)
  );

  assign armed = u_regs.armed;

endmodule
