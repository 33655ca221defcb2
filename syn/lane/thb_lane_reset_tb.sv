module thb_lane_reset_tb;

  timeunit 1ps; timeprecision 1ps;

  import thb_lane_pkg::*;

  localparam int NUM_CHANNELS = THB_LANE_CFG_DEFAULT.NUM_CHANNELS;
  localparam int CLOCK_PERIOD = 2353;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 32;

  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  thb_lane_apb_rsp_t                    apb_rsp;
  thb_lane_wsp_t                        wsp;
  thb_lane_phy_req_t [NUM_CHANNELS-1:0] phy_req;
  logic                                 irq;

  thb_lane_syn_top u_netlist (
      .clk    (clk),
      .rst_n  (rst_n),
      .apb_req('0),
      .apb_rsp(apb_rsp),
      .wsp    (wsp),
      .wso    (1'b0),
      .phy_req(phy_req),
      .phy_rsp('0),
      .irq    (irq)
  );

  always #(CLOCK_PERIOD / 2) clk = !clk;

  // control outputs by name
  function automatic int unsigned count_unknown(input bit show);
    logic [127:0] values[string];
    int unsigned unknown = 0;
    values["apb pready"] = 128'(apb_rsp.pready);
    values["apb pslverr"] = 128'(apb_rsp.pslverr);
    values["irq"] = 128'(irq);
    values["wrck"] = 128'(wsp.wrck);
    values["wrstn"] = 128'(wsp.wrstn);
    values["select_wir"] = 128'(wsp.select_wir);
    values["capture_wr"] = 128'(wsp.capture_wr);
    values["shift_wr"] = 128'(wsp.shift_wr);
    values["update_wr"] = 128'(wsp.update_wr);
    values["wsi"] = 128'(wsp.wsi);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      values[$sformatf("phy[%0d] training_active", channel)] =
          128'(phy_req[channel].training_active);
      values[$sformatf("phy[%0d] remap", channel)] = 128'(phy_req[channel].remap);
      values[$sformatf("phy[%0d] drive_en", channel)] = 128'(phy_req[channel].drive_en);
      values[$sformatf("phy[%0d] drive_req", channel)] = 128'(phy_req[channel].drive_req);
      values[$sformatf("phy[%0d] sample_req", channel)] = 128'(phy_req[channel].sample_req);
      values[$sformatf("phy[%0d] delay_valid", channel)] = 128'(phy_req[channel].delay_valid);
      values[$sformatf("phy[%0d] check_req", channel)] = 128'(phy_req[channel].check_req);
    end
    foreach (values[name]) begin
      if ($isunknown(values[name])) begin
        unknown++;
        if (show) $display("unknown after reset: %s = %b", name, values[name]);
      end
    end
    return unknown;
  endfunction

  int unsigned failures = 0;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if (count_unknown(failures == 0) != 0) failures++;
    end
    if (failures != 0) begin
      $error("control outputs unknown in %0d of %0d cycles after reset", failures, CHECK_CYCLES);
      $fatal(1, "RESET CHECK FAILED");
    end
    $display("every control output known for %0d cycles after reset", CHECK_CYCLES);
    $display("RESET CHECK PASSED");
    $finish;
  end

endmodule
