module thb_timing_pc
  import thb_pkg::*;
#(
    parameter int unsigned PC         = 0,
    parameter int unsigned WIDTH      = LONG_TIMING_WIDTH + 1,
    parameter int unsigned SOON_SLOTS = 5
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  thb_row_slot_t [NUM_SLOTS-1:0]            issue_row,
    input  thb_col_slot_t [NUM_SLOTS-1:0]            issue_col,
    input  logic          [NUM_SLOTS-1:0][WIDTH-1:0] after_faw,
    input  logic          [NUM_SLOTS-1:0][WIDTH-1:0] after_ccd,
    input  logic          [NUM_SLOTS-1:0][WIDTH-1:0] after_write_read,
    input  logic          [NUM_SLOTS-1:0][WIDTH-1:0] after_read_write,
    input  logic          [NUM_SLOTS-1:0][WIDTH-1:0] after_rfc,
    input  logic          [NUM_SLOTS-1:0][WIDTH-1:0] until_ccd,
    input  logic          [NUM_SLOTS-1:0][WIDTH-1:0] until_write_read,
    input  logic          [NUM_SLOTS-1:0][WIDTH-1:0] until_read_write,
    input  logic          [NUM_SLOTS-1:0][WIDTH-1:0] until_rfc,
    output logic          [NUM_SLOTS-1:0]            faw_ok,
    output logic          [NUM_SLOTS-1:0]            read_ok,
    output logic          [NUM_SLOTS-1:0]            write_ok,
    output logic          [  NUM_SLOTS:0]            ref_ok,
    output logic          [    WIDTH-1:0]            faw_wait,
    output logic          [    WIDTH-1:0]            read_wait,
    output logic          [    WIDTH-1:0]            write_wait,
    output logic          [    WIDTH-1:0]            ref_wait
);

  logic [NUM_SLOTS-1:0] act_hit;
  logic [NUM_SLOTS-1:0] ref_hit;
  logic [NUM_SLOTS-1:0] read_hit;
  logic [NUM_SLOTS-1:0] write_hit;

  // issue decode
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      logic row_here;
      logic col_here;
      row_here     = issue_row[s].pc == 1'(PC);
      col_here     = issue_col[s].pc == 1'(PC);
      act_hit[s]   = row_here && (issue_row[s].cmd == ROW_ACT);
      ref_hit[s]   = row_here && (issue_row[s].cmd == ROW_REF);
      read_hit[s]  = col_here && ((issue_col[s].cmd == COL_RD) || (issue_col[s].cmd == COL_RDA));
      write_hit[s] = col_here && ((issue_col[s].cmd == COL_WR) || (issue_col[s].cmd == COL_WRA));
    end
  end

  // four-activate window
  thb_timing_faw #(
      .WIDTH(WIDTH)
  ) u_faw (
      .clk        (clk),
      .rst_n      (rst_n),
      .after_faw  (after_faw),
      .act_hit    (act_hit),
      .ok         (faw_ok),
      .oldest_wait(faw_wait)
  );

  // earliest RD, tCCD and tWTR
  thb_timing_counter #(
      .WIDTH      (WIDTH),
      .NUM_OPTIONS(2 * NUM_SLOTS),
      .NUM_LIMITS (NUM_SLOTS),
      .SOON_SLOTS (SOON_SLOTS)
  ) u_read (
      .clk              (clk),
      .rst_n            (rst_n),
      .option_wait      ({after_write_read, after_ccd}),
      .option_fits      ('0),
      .option_wait_last ({after_write_read, after_ccd}),
      .option_until_last({until_write_read, until_ccd}),
      .option_hit       ({write_hit, read_hit}),
      .wait_slots       (read_wait),
      .ok               (read_ok)
  );

  // earliest WR, tCCD and tRTW
  thb_timing_counter #(
      .WIDTH      (WIDTH),
      .NUM_OPTIONS(2 * NUM_SLOTS),
      .NUM_LIMITS (NUM_SLOTS),
      .SOON_SLOTS (SOON_SLOTS)
  ) u_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .option_wait      ({after_read_write, after_ccd}),
      .option_fits      ('0),
      .option_wait_last ({after_read_write, after_ccd}),
      .option_until_last({until_read_write, until_ccd}),
      .option_hit       ({read_hit, write_hit}),
      .wait_slots       (write_wait),
      .ok               (write_ok)
  );

  // tRFC, nothing reaches the PC
  thb_timing_counter #(
      .WIDTH      (WIDTH),
      .NUM_OPTIONS(NUM_SLOTS),
      .NUM_LIMITS (NUM_SLOTS + 1),
      .SOON_SLOTS (SOON_SLOTS)
  ) u_ref (
      .clk              (clk),
      .rst_n            (rst_n),
      .option_wait      (after_rfc),
      .option_fits      ('0),
      .option_wait_last (after_rfc),
      .option_until_last(until_rfc),
      .option_hit       (ref_hit),
      .wait_slots       (ref_wait),
      .ok               (ref_ok)
  );

`ifndef SYNTHESIS
  // assertions sample rst_n on the clock, the flops use it asynchronously
  // verilator lint_off SYNCASYNCNET
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_check
    a_four_act_window :
    assert property (@(posedge clk) disable iff (!rst_n) act_hit[s] |-> faw_ok[s]);

    a_read_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) read_hit[s] |-> read_ok[s]);

    a_write_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) write_hit[s] |-> write_ok[s]);

    a_refresh_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) ref_hit[s] |-> ref_ok[s]);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
