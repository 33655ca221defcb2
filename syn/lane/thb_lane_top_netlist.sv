// Stands in for thb_lane_top in gate-level runs, so that the lane testbench drives the synthesized
// netlist of the default build (module thb_lane_syn_top) through its struct ports.
module thb_lane_top
  import thb_lane_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = THB_LANE_CFG_DEFAULT.NUM_CHANNELS,
    parameter int unsigned MAX_WDR_BITS = THB_LANE_CFG_DEFAULT.MAX_WDR_BITS,
    parameter int unsigned TAP_WIDTH = THB_LANE_CFG_DEFAULT.TAP_WIDTH,
    parameter int unsigned LANE_MAP = int'(THB_LANE_CFG_DEFAULT.LANE_MAP),
    parameter type apb_req_t = thb_lane_apb_req_t,
    parameter type apb_rsp_t = thb_lane_apb_rsp_t,
    parameter type phy_req_t = thb_lane_phy_req_t,
    parameter type phy_rsp_t = thb_lane_phy_rsp_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  apb_req_t                         apb_req,
    output apb_rsp_t                         apb_rsp,
    output thb_lane_wsp_t                    wsp,
    input  logic                             wso,
    output phy_req_t      [NUM_CHANNELS-1:0] phy_req,
    input  phy_rsp_t      [NUM_CHANNELS-1:0] phy_rsp,
    output logic                             irq
);

  thb_lane_syn_top u_netlist (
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

  if (NUM_CHANNELS != THB_LANE_CFG_DEFAULT.NUM_CHANNELS || MAX_WDR_BITS != THB_LANE_CFG_DEFAULT.MAX_WDR_BITS
      || TAP_WIDTH != THB_LANE_CFG_DEFAULT.TAP_WIDTH
      || LANE_MAP != int'(THB_LANE_CFG_DEFAULT.LANE_MAP)) begin : g_default_only
    $error("the netlist is of the default build only");
  end

endmodule
