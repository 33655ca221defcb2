// the bench mixes int and longint arithmetic freely
/* verilator lint_off WIDTH */
module tb_checker
  import thb_pkg::*;
  import tb_rules_pkg::*;
  import tb_order_pkg::*;
(
    input logic         clk,
    input thb_phy_req_t phy_req,
    input thb_phy_rsp_t phy_rsp,
    input logic         irq
);

  longint unsigned count = 0;
  bit trace = 1'b0;

  initial trace = $test$plusargs("TRACE");

  // command trace for debugging
  always @(posedge clk) begin
    if (trace) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (phy_req.row[s].cmd != ROW_NOP)
          $display("[slot %0d] %s", 2 * count + s, rules.row_text(phy_req.row[s]));
        if (phy_req.col[s].cmd != COL_NOP)
          $display("[slot %0d] %s", 2 * count + s, rules.col_text(phy_req.col[s]));
      end
    end
  end

  always @(posedge clk) begin
    rules.step(phy_req, phy_rsp, irq, count);
    order.step(phy_req, count);
    count++;
  end

endmodule
