interface tb_if
  import thb_pkg::*;
(
    input logic clk
);

  logic rst_n;
  logic irq;
  logic r_valid;
  thb_apb_req_t apb_req;
  thb_apb_rsp_t apb_rsp;
  thb_phy_req_t phy_req;
  thb_phy_rsp_t phy_rsp;

endinterface
