// Stands in for thb_top in gate-level runs, so that the top-level testbench drives the synthesized
// netlist (module thb_syn_top, built at the same parameters as CFG) through its struct ports.
module thb_top
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT,
    parameter type axi_req_t = thb_axi_req_t,
    parameter type axi_rsp_t = thb_axi_rsp_t,
    parameter type apb_req_t = thb_apb_req_t,
    parameter type apb_rsp_t = thb_apb_rsp_t,
    parameter type phy_req_t = thb_phy_req_t,
    parameter type phy_rsp_t = thb_phy_rsp_t
) (
    input  logic     clk,
    input  logic     rst_n,
    input  axi_req_t axi_req,
    output axi_rsp_t axi_rsp,
    input  apb_req_t apb_req,
    output apb_rsp_t apb_rsp,
    output phy_req_t phy_req,
    input  phy_rsp_t phy_rsp,
    output logic     irq
);

  // The netlist has no unit interface. The bench's offer monitor reads these nets, and sees no
  // offers in gate-level runs.
  thb_row_cand_t [NUM_ROW_CAND-1:0]                row_cand;
  thb_col_cand_t [NUM_COL_CAND-1:0]                col_cand;
  logic          [NUM_ROW_CAND-1:0][NUM_SLOTS-1:0] row_ok;
  logic          [NUM_COL_CAND-1:0][NUM_SLOTS-1:0] col_ok;

  assign row_cand = '0;
  assign col_cand = '0;
  assign row_ok   = '0;
  assign col_ok   = '0;

  thb_syn_top u_netlist (
      .clk     (clk),
      .rst_n   (rst_n),
      .apb_req (apb_req),
      .apb_rsp (apb_rsp),
      .phy_req (phy_req),
      .phy_rsp (phy_rsp),
      .irq     (irq),
      .aw_id   (axi_req.aw.id),
      .aw_addr (axi_req.aw.addr),
      .aw_len  (axi_req.aw.len),
      .aw_size (axi_req.aw.size),
      .aw_burst(axi_req.aw.burst),
      .aw_lock (axi_req.aw.lock),
      .aw_cache(axi_req.aw.cache),
      .aw_prot (axi_req.aw.prot),
      .aw_qos  (axi_req.aw.qos),
      .aw_valid(axi_req.aw_valid),
      .aw_ready(axi_rsp.aw_ready),
      .w_data  (axi_req.w.data),
      .w_strb  (axi_req.w.strb),
      .w_last  (axi_req.w.last),
      .w_valid (axi_req.w_valid),
      .w_ready (axi_rsp.w_ready),
      .b_id    (axi_rsp.b.id),
      .b_resp  (axi_rsp.b.resp),
      .b_valid (axi_rsp.b_valid),
      .b_ready (axi_req.b_ready),
      .ar_id   (axi_req.ar.id),
      .ar_addr (axi_req.ar.addr),
      .ar_len  (axi_req.ar.len),
      .ar_size (axi_req.ar.size),
      .ar_burst(axi_req.ar.burst),
      .ar_lock (axi_req.ar.lock),
      .ar_cache(axi_req.ar.cache),
      .ar_prot (axi_req.ar.prot),
      .ar_qos  (axi_req.ar.qos),
      .ar_valid(axi_req.ar_valid),
      .ar_ready(axi_rsp.ar_ready),
      .r_id    (axi_rsp.r.id),
      .r_data  (axi_rsp.r.data),
      .r_resp  (axi_rsp.r.resp),
      .r_last  (axi_rsp.r.last),
      .r_valid (axi_rsp.r_valid),
      .r_ready (axi_req.r_ready)
  );

endmodule
