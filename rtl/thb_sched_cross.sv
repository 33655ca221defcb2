module thb_sched_cross
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT,
    localparam int unsigned QD = CFG.QUEUE_DEPTH,
    localparam int unsigned BW = $clog2(CFG.NUM_BANKS),
    localparam int unsigned QW = $clog2(QD)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   rd_insert,
    input  logic [     QW-1:0]     rd_index,
    input  logic                   wr_insert,
    input  logic [     QW-1:0]     wr_index,
    input  logic [     QD-1:0]     rd_live,
    input  logic [     QD-1:0]     wr_live,
    input  logic [     QD-1:0][BW-1:0] rd_bank,
    input  logic [     QD-1:0][BW-1:0] wr_bank,
    input  logic [     QD-1:0]     rd_col_request,
    input  logic [     QD-1:0]     wr_col_request,
    input  logic [     QD-1:0]     rd_act_request,
    input  logic [     QD-1:0]     wr_act_request,
    input  logic [     QD-1:0]     rd_pre_request,
    input  logic [     QD-1:0]     wr_pre_request,
    output logic [     QD-1:0]     rd_col_beaten,
    output logic [     QD-1:0]     wr_col_beaten,
    output logic [     QD-1:0]     rd_act_beaten,
    output logic [     QD-1:0]     wr_act_beaten,
    output logic [     QD-1:0]     rd_pre_beaten,
    output logic [     QD-1:0]     wr_pre_beaten,
    output logic [     QD-1:0]     rd_bank_later,
    output logic [     QD-1:0]     wr_bank_later
);

  // write_first_q[r][w]: write entry w entered before read entry r
  logic [QD-1:0][QD-1:0] write_first_q;
  logic [QD-1:0][QD-1:0] same_bank;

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
      for (int w = 0; w < QD; w++) same_bank[r][w] = (rd_bank[r] == wr_bank[w]);
    end
  end

  // older requests of the other queue
  always_comb begin
    rd_col_beaten = '0;
    wr_col_beaten = '0;
    rd_act_beaten = '0;
    wr_act_beaten = '0;
    rd_pre_beaten = '0;
    wr_pre_beaten = '0;
    rd_bank_later = '0;
    wr_bank_later = '0;
    for (int r = 0; r < QD; r++) begin
      for (int w = 0; w < QD; w++) begin
        if (write_first_q[r][w]) begin
          rd_col_beaten[r] = rd_col_beaten[r] | wr_col_request[w];
          rd_act_beaten[r] = rd_act_beaten[r] | wr_act_request[w];
          rd_pre_beaten[r] = rd_pre_beaten[r] | wr_pre_request[w];
          rd_bank_later[r] = rd_bank_later[r] | (wr_live[w] & same_bank[r][w]);
        end else begin
          wr_col_beaten[w] = wr_col_beaten[w] | rd_col_request[r];
          wr_act_beaten[w] = wr_act_beaten[w] | rd_act_request[r];
          wr_pre_beaten[w] = wr_pre_beaten[w] | rd_pre_request[r];
          wr_bank_later[w] = wr_bank_later[w] | (rd_live[r] & same_bank[r][w]);
        end
      end
    end
  end

endmodule
