module thb_reset_tb;

  timeunit 1ps; timeprecision 1ps;

  import thb_pkg::*;

  parameter int AXI_ID_WIDTH = 8;

  localparam int CLOCK_PERIOD = 2353;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 32;

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  thb_apb_rsp_t                      apb_rsp;
  thb_phy_req_t                      phy_req;
  logic                              irq;
  logic                              aw_ready;
  logic                              w_ready;
  logic         [  AXI_ID_WIDTH-1:0] b_id;
  logic         [               1:0] b_resp;
  logic                              b_valid;
  logic                              ar_ready;
  logic         [  AXI_ID_WIDTH-1:0] r_id;
  logic         [AXI_DATA_WIDTH-1:0] r_data;
  logic         [               1:0] r_resp;
  logic                              r_last;
  logic                              r_valid;

  thb_syn_top u_netlist (
      .clk     (clk),
      .rst_n   (rst_n),
      .apb_req ('0),
      .apb_rsp (apb_rsp),
      .phy_req (phy_req),
      .phy_rsp ('0),
      .irq     (irq),
      .aw_id   ('0),
      .aw_addr ('0),
      .aw_len  ('0),
      .aw_size ('0),
      .aw_burst('0),
      .aw_lock (1'b0),
      .aw_cache('0),
      .aw_prot ('0),
      .aw_qos  ('0),
      .aw_valid(1'b0),
      .aw_ready(aw_ready),
      .w_data  ('0),
      .w_strb  ('0),
      .w_last  (1'b0),
      .w_valid (1'b0),
      .w_ready (w_ready),
      .b_id    (b_id),
      .b_resp  (b_resp),
      .b_valid (b_valid),
      .b_ready (1'b0),
      .ar_id   ('0),
      .ar_addr ('0),
      .ar_len  ('0),
      .ar_size ('0),
      .ar_burst('0),
      .ar_lock (1'b0),
      .ar_cache('0),
      .ar_prot ('0),
      .ar_qos  ('0),
      .ar_valid(1'b0),
      .ar_ready(ar_ready),
      .r_id    (r_id),
      .r_data  (r_data),
      .r_resp  (r_resp),
      .r_last  (r_last),
      .r_valid (r_valid),
      .r_ready (1'b0)
  );

  always #(CLOCK_PERIOD / 2) clk = !clk;

  // control outputs by name
  function automatic int unsigned count_unknown(input bit show);
    logic [63:0] values[string];
    int unsigned unknown = 0;
    values["aw_ready"] = 64'(aw_ready);
    values["w_ready"] = 64'(w_ready);
    values["ar_ready"] = 64'(ar_ready);
    values["b_valid"] = 64'(b_valid);
    values["r_valid"] = 64'(r_valid);
    values["apb pready"] = 64'(apb_rsp.pready);
    values["irq"] = 64'(irq);
    values["phy dram_rst_n"] = 64'(phy_req.dram_rst_n);
    values["phy cke"] = 64'(phy_req.cke);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      values[$sformatf("phy row[%0d].cmd", slot)] = 64'(phy_req.row[slot].cmd);
      values[$sformatf("phy col[%0d].cmd", slot)] = 64'(phy_req.col[slot].cmd);
      for (int pc = 0; pc < NUM_PC; pc++) begin
        values[$sformatf("phy wdata[%0d][%0d].valid", pc, slot)] =
            64'(phy_req.wdata[pc][slot].valid);
      end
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
