module thb_sched_mode
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT,
    localparam int unsigned QD = CFG.QUEUE_DEPTH,
    localparam int unsigned QW = $clog2(QD)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [QUEUE_COUNT_WIDTH-1:0] wr_high,
    input  logic [QUEUE_COUNT_WIDTH-1:0] wr_low,
    input  logic [  WDB_COUNT_WIDTH-1:0] wdb_high,
    input  logic [  WDB_COUNT_WIDTH-1:0] wdb_count,
    input  logic [QUEUE_COUNT_WIDTH-1:0] wr_count,
    input  logic                         rd_chain_free,
    input  logic                         wr_chain_free,
    input  logic                         rd_aged_any,
    input  logic                         wr_aged_any,
    input  logic                         wr_aged_win,
    input  logic [               QW-1:0] rd_aged_index,
    input  logic [               QW-1:0] wr_aged_index,
    input  logic [               QD-1:0] rd_blocked,
    input  logic [               QD-1:0] wr_blocked,
    input  logic                         col_fire,
    input  logic                         last_done,
    input  logic                         last_write,
    input  logic [               QW-1:0] last_index,
    output logic                         mode_write
);

  localparam int unsigned MIN_BATCH = 4;

  logic          mode_write_q;
  logic          hold_q;
  logic          hold_write_q;
  logic [QW-1:0] hold_index_q;
  logic          hold_done_q;
  logic [   2:0] batch_q;

  // waiting counts only requests whose chain lets them issue
  logic          mode_write_d;
  logic          hold_d;
  logic          hold_start;
  logic          hold_target_done;
  logic          hold_target_blocked;
  logic          hold_mode_free;
  logic          wdb_high_reached;
  logic          write_trigger;
  logic          read_trigger;

  assign wdb_high_reached = wdb_count >= wdb_high;
  assign write_trigger = wr_chain_free & ~rd_aged_any
      & ((wr_count >= wr_high) | wdb_high_reached | ~rd_chain_free | wr_aged_any);
  assign read_trigger = rd_chain_free & ~wr_aged_any
      & (rd_aged_any | ~wr_chain_free | ((wr_count <= wr_low) & ~wdb_high_reached));
  assign hold_start = ~hold_q & rd_aged_any & wr_aged_any;
  assign hold_target_blocked = ~hold_done_q
      & (hold_write_q ? wr_blocked[hold_index_q] : rd_blocked[hold_index_q]);
  assign hold_target_done = hold_done_q
      | (last_done & (last_write == hold_write_q) & (last_index == hold_index_q));
  assign hold_mode_free = mode_write_q ? wr_chain_free : rd_chain_free;

  always_comb begin
    mode_write_d = mode_write_q;
    hold_d = hold_q;
    if (hold_q) begin
      // A hold ends once its batch is done, or as soon as no request of the held mode can issue,
      // because the batch would never complete. A target that has come to be blocked in its bank
      // gives the hold up too.
      if ((hold_done_q && batch_q >= 3'(MIN_BATCH)) || hold_target_blocked || !hold_mode_free) begin
        hold_d = 1'b0;
      end
    end else if (hold_start) begin
      mode_write_d = wr_aged_win;
      hold_d = 1'b1;
    end else if (!mode_write_q) begin
      if (write_trigger) mode_write_d = 1'b1;
    end else begin
      if (read_trigger) mode_write_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_write_q <= 1'b0;
      hold_q <= 1'b0;
      hold_write_q <= 1'b0;
      hold_index_q <= '0;
      hold_done_q <= 1'b0;
      batch_q <= '0;
    end else begin
      mode_write_q <= mode_write_d;
      hold_q <= hold_d;
      if (hold_start) begin
        hold_write_q <= wr_aged_win;
        hold_index_q <= wr_aged_win ? wr_aged_index : rd_aged_index;
        hold_done_q <= 1'b0;
        batch_q <= '0;
      end else if (hold_q) begin
        hold_done_q <= hold_target_done;
        if (col_fire && batch_q != 3'(MIN_BATCH)) batch_q <= batch_q + 1'b1;
      end
    end
  end

  assign mode_write = mode_write_q;

`ifndef SYNTHESIS
  // the reset only disables these checks
  // verilator lint_off SYNCASYNCNET
  hold_follows_aged :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_start |=> hold_q && mode_write_q == $past(
      wr_aged_win
  ));

  // a hold never outlives the last request of its mode that can issue
  hold_needs_free_request :
  assert property (@(posedge clk) disable iff (!rst_n) hold_q && !hold_mode_free |=> !hold_q);

  batch_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) batch_q <= 3'(MIN_BATCH));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
