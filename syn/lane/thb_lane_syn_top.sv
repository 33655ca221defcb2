module thb_lane_syn_top
  import thb_lane_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = THB_LANE_CFG_DEFAULT.NUM_CHANNELS,
    parameter int unsigned MAX_WDR_BITS = THB_LANE_CFG_DEFAULT.MAX_WDR_BITS,
    parameter int unsigned TAP_WIDTH = THB_LANE_CFG_DEFAULT.TAP_WIDTH,
    parameter int unsigned LANE_MAP = int'(THB_LANE_CFG_DEFAULT.LANE_MAP)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  thb_lane_apb_req_t                    apb_req,
    output thb_lane_apb_rsp_t                    apb_rsp,
    output thb_lane_wsp_t                        wsp,
    input  logic                                 wso,
    output thb_lane_phy_req_t [NUM_CHANNELS-1:0] phy_req,
    input  thb_lane_phy_rsp_t [NUM_CHANNELS-1:0] phy_rsp,
    output logic                                 irq
);

  thb_lane_top #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_WDR_BITS(MAX_WDR_BITS),
      .TAP_WIDTH   (TAP_WIDTH),
      .LANE_MAP    (LANE_MAP)
  ) u_top (
      .clk    (clk),
      .rst_n  (rst_n),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp),
      .wsp    (wsp),
      .wso    (wso),
      .phy_req(phy_req),
      .phy_rsp(phy_rsp),
      .irq    (irq)
  );

endmodule
