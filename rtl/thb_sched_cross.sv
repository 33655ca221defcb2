module thb_sched_cross
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT,
    localparam int unsigned QD = CFG.QUEUE_DEPTH,
    localparam int unsigned BW = $clog2(CFG.NUM_BANKS),
    localparam int unsigned QW = $clog2(QD)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  rd_insert,
    input  logic [QW-1:0]         rd_index,
    input  logic                  wr_insert,
    input  logic [QW-1:0]         wr_index,
    input  logic [QD-1:0]         rd_live,
    input  logic [QD-1:0]         wr_live,
    input  logic [QD-1:0][BW-1:0] rd_bank,
    input  logic [QD-1:0][BW-1:0] wr_bank,
    input  logic [QD-1:0]         rd_col_request,
    input  logic [QD-1:0]         wr_col_request,
    input  logic [QD-1:0]         rd_act_request,
    input  logic [QD-1:0]         wr_act_request,
    input  logic [QD-1:0]         rd_pre_request,
    input  logic [QD-1:0]         wr_pre_request,
    input  logic [QD-1:0]         rd_aged_request,
    input  logic [QD-1:0]         wr_aged_request,
    output logic [QD-1:0]         rd_col_beaten,
    output logic [QD-1:0]         wr_col_beaten,
    output logic [QD-1:0]         rd_act_beaten,
    output logic [QD-1:0]         wr_act_beaten,
    output logic [QD-1:0]         rd_pre_beaten,
    output logic [QD-1:0]         wr_pre_beaten,
    output logic [QD-1:0]         rd_aged_beaten,
    output logic [QD-1:0]         wr_aged_beaten,
    output logic [QD-1:0]         rd_bank_later,
    output logic [QD-1:0]         wr_bank_later
);

  // write_first_q[r][w]: write entry w entered before read entry r
  logic [QD-1:0][QD-1:0] write_first_q;
  logic [QD-1:0][QD-1:0] read_first;
  logic [QD-1:0][QD-1:0] same_bank;
  logic [QD-1:0][QD-1:0] bank_peer;

  // A new read is younger than every write in the queue. The slot of a write that enters in the
  // same cycle is not live yet, so that write stays younger, as the read-first rule wants.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_first_q <= '0;
    end else begin
      for (int r = 0; r < QD; r++) begin
        if (rd_insert && rd_index == QW'(r)) begin
          write_first_q[r] <= wr_live;
        end else if (wr_insert) begin
          write_first_q[r][wr_index] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < QD; r++) begin
      for (int w = 0; w < QD; w++) begin
        same_bank[r][w] = (rd_bank[r] == wr_bank[w]);
        bank_peer[w][r] = same_bank[r][w];
      end
    end
  end

  // older requests of the other queue
  always_comb begin
    for (int r = 0; r < QD; r++) begin
      for (int w = 0; w < QD; w++) read_first[w][r] = ~write_first_q[r][w];
    end
  end

  always_comb begin
    for (int r = 0; r < QD; r++) begin
      rd_col_beaten[r]  = |(wr_col_request & write_first_q[r]);
      rd_act_beaten[r]  = |(wr_act_request & write_first_q[r]);
      rd_pre_beaten[r]  = |(wr_pre_request & write_first_q[r]);
      rd_aged_beaten[r] = |(wr_aged_request & write_first_q[r]);
      rd_bank_later[r]  = |(wr_live & write_first_q[r] & same_bank[r]);
    end
    for (int w = 0; w < QD; w++) begin
      wr_col_beaten[w]  = |(rd_col_request & read_first[w]);
      wr_act_beaten[w]  = |(rd_act_request & read_first[w]);
      wr_pre_beaten[w]  = |(rd_pre_request & read_first[w]);
      wr_aged_beaten[w] = |(rd_aged_request & read_first[w]);
      wr_bank_later[w]  = |(rd_live & read_first[w] & bank_peer[w]);
    end
  end

`ifndef SYNTHESIS
  // the reset only disables this check
  // verilator lint_off SYNCASYNCNET
  read_first_in_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_insert && wr_insert |=> !write_first_q[$past(
      rd_index
  )][$past(
      wr_index
  )]);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
