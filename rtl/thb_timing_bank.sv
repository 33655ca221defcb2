module thb_timing_bank
  import thb_pkg::*;
#(
    parameter thb_cfg_t    CFG        = THB_CFG_DEFAULT,
    parameter int unsigned WIDTH      = LONG_TIMING_WIDTH + 1,
    parameter int unsigned SOON_SLOTS = 5
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic [    NUM_SLOTS-1:0]                    act_hit,
    input  logic [    NUM_SLOTS-1:0]                    close_hit,
    input  logic [    NUM_SLOTS-1:0]                    refsb_hit,
    input  logic [    NUM_SLOTS-1:0]                    rd_hit,
    input  logic [    NUM_SLOTS-1:0]                    wr_hit,
    input  logic [    NUM_SLOTS-1:0]                    rda_hit,
    input  logic [    NUM_SLOTS-1:0]                    wra_hit,
    input  logic [    NUM_SLOTS-1:0]                    act_other_hit,
    input  logic [    NUM_SLOTS-1:0]                    refsb_other_hit,
    input  logic [    NUM_SLOTS-1:0][CFG.ROW_WIDTH-1:0] act_row,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] after_rp,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] after_rc,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] after_rfcsb,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] after_ras,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] after_rtp,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] after_write,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] after_rcd,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] after_rrd,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] after_rrefd,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] until_rp,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] until_rc,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] until_rfcsb,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] until_ras,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] until_rtp,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] until_write,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] until_rcd,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] until_rrd,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] until_rrefd,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] after_rtp_rp,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] after_write_rp,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] until_rtp_rp,
    input  logic [    NUM_SLOTS-1:0][        WIDTH-1:0] until_write_rp,
    input  logic [        WIDTH-1:0]                    trp,
    input  logic [        WIDTH-1:0]                    trp_minus_two,
    output logic                                        open,
    output logic [CFG.ROW_WIDTH-1:0]                    row,
    output logic [      NUM_SLOTS:0]                    rc_ok,
    output logic [      NUM_SLOTS:0]                    rp_ok,
    output logic [      NUM_SLOTS:0]                    rfcsb_ok,
    output logic [    NUM_SLOTS-1:0]                    pre_ok,
    output logic [    NUM_SLOTS-1:0]                    rcd_ok,
    output logic [    NUM_SLOTS-1:0]                    act_spacing_ok,
    output logic [    NUM_SLOTS-1:0]                    refsb_spacing_ok,
    output logic [        WIDTH-1:0]                    rc_wait,
    output logic [        WIDTH-1:0]                    rp_wait,
    output logic [        WIDTH-1:0]                    rfcsb_wait,
    output logic [        WIDTH-1:0]                    ras_wait,
    output logic [        WIDTH-1:0]                    column_pre_wait,
    output logic [        WIDTH-1:0]                    rcd_wait,
    output logic [        WIDTH-1:0]                    act_spacing_wait,
    output logic [        WIDTH-1:0]                    refsb_spacing_wait
);

  localparam int unsigned RP_OPTIONS = 3 * NUM_SLOTS;

  // the auto-precharge options depend on the bank state
  localparam logic [RP_OPTIONS-1:0] RP_HELD = {{(2 * NUM_SLOTS) {1'b1}}, {NUM_SLOTS{1'b0}}};

  logic [    NUM_SLOTS-1:0]            open_before;
  logic [    NUM_SLOTS-1:0]            precharge_hit;
  logic                                open_next;
  logic [CFG.ROW_WIDTH-1:0]            row_next;

  logic [    NUM_SLOTS-1:0]            ras_ok;
  logic [    NUM_SLOTS-1:0]            column_pre_ok;
  logic [        WIDTH-1:0]            ras_last;
  logic [        WIDTH-1:0]            column_pre_last;
  logic [    NUM_SLOTS-1:0][WIDTH-1:0] after_rda;
  logic [    NUM_SLOTS-1:0][WIDTH-1:0] after_wra;
  logic [    NUM_SLOTS-1:0][WIDTH-1:0] after_rda_last;
  logic [    NUM_SLOTS-1:0][WIDTH-1:0] after_wra_last;
  logic [    NUM_SLOTS-1:0][WIDTH-1:0] until_rda_last;
  logic [    NUM_SLOTS-1:0][WIDTH-1:0] until_wra_last;

  // open row, slot 0 before slot 1
  always_comb begin
    open_next = open;
    row_next  = row;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      open_before[s] = open_next;
      if (act_hit[s]) begin
        open_next = 1'b1;
        row_next  = act_row[s];
      end else if (close_hit[s] || rda_hit[s] || wra_hit[s]) begin
        open_next = 1'b0;
      end
    end
  end

  // A PRE or PREA to a bank that is already closed has no effect, so only a precharge that finds
  // the bank open starts tRP. tRAS keeps a precharge out of slot 1 after an ACT in slot 0.
  assign precharge_hit[0] = close_hit[0] && open;
  assign precharge_hit[1] = close_hit[1] && open && !(close_hit[0] || rda_hit[0] || wra_hit[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= 1'b0;
      row  <= '0;
    end else begin
      open <= open_next;
      row  <= row_next;
    end
  end

  // auto-precharge
  // An RDA or WRA precharges at the latest of tRAS, the column-to-PRE wait of earlier commands and its
  // own tRTP or write recovery, and tRP runs from there. The column-to-PRE wait includes the write
  // recovery of an earlier WR, which can still be running when an RDA issues after tWTR. The three are
  // compared on the counters themselves, with the tRP sums formed beside the compares. The tRP
  // counter selects its option a cycle after the hit, so the option is formed a second time from
  // the waits of the last cycle.
  function automatic logic [WIDTH-1:0] auto_precharge(
      input logic [WIDTH-1:0] ras, input logic [WIDTH-1:0] column_pre,
      input logic [WIDTH-1:0] own_until, input logic [WIDTH-1:0] own_rp,
      input logic [WIDTH-1:0] rp);
    logic own_first;
    own_first = (ras <= own_until) && (column_pre <= own_until);
    if (own_first) begin
      return own_rp;
    end
    return (ras > column_pre) ? ras + rp : column_pre + rp;
  endfunction

  assign pre_ok = ras_ok & column_pre_ok;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      after_rda[s] =
          auto_precharge(ras_wait, column_pre_wait, until_rtp[s], after_rtp_rp[s], trp_minus_two);
      after_wra[s] = auto_precharge(ras_wait, column_pre_wait, until_write[s], after_write_rp[s],
                                    trp_minus_two);
      after_rda_last[s] =
          auto_precharge(ras_last, column_pre_last, until_rtp[s], after_rtp_rp[s], trp_minus_two);
      after_wra_last[s] = auto_precharge(ras_last, column_pre_last, until_write[s],
                                         after_write_rp[s], trp_minus_two);
      until_rda_last[s] =
          auto_precharge(ras_last, column_pre_last, until_rtp[s], until_rtp_rp[s], trp);
      until_wra_last[s] =
          auto_precharge(ras_last, column_pre_last, until_write[s], until_write_rp[s], trp);
    end
  end

  // ACT to ACT, tRC
  thb_timing_counter #(
      .WIDTH      (WIDTH),
      .NUM_OPTIONS(NUM_SLOTS),
      .NUM_LIMITS (NUM_SLOTS + 1),
      .SOON_SLOTS (SOON_SLOTS)
  ) u_rc (
      .clk              (clk),
      .rst_n            (rst_n),
      .option_wait      (after_rc),
      .option_wait_last (after_rc),
      .option_until_last(until_rc),
      .option_hit       (act_hit),
      .wait_slots       (rc_wait),
      .wait_last        (),
      .ok               (rc_ok)
  );

  // precharge to ACT, REF, REFSB, MRS and SRE, tRP
  thb_timing_counter #(
      .WIDTH      (WIDTH),
      .NUM_OPTIONS(RP_OPTIONS),
      .NUM_LIMITS (NUM_SLOTS + 1),
      .SOON_SLOTS (SOON_SLOTS),
      .HELD_OK    (RP_HELD)
  ) u_rp (
      .clk              (clk),
      .rst_n            (rst_n),
      .option_wait      ({after_wra, after_rda, after_rp}),
      .option_wait_last ({after_wra_last, after_rda_last, after_rp}),
      .option_until_last({until_wra_last, until_rda_last, until_rp}),
      .option_hit       ({wra_hit, rda_hit, precharge_hit}),
      .wait_slots       (rp_wait),
      .wait_last        (),
      .ok               (rp_ok)
  );

  // REFSB to ACT, REFSB, REF and SRE, tRFCSB
  thb_timing_counter #(
      .WIDTH      (WIDTH),
      .NUM_OPTIONS(NUM_SLOTS),
      .NUM_LIMITS (NUM_SLOTS + 1),
      .SOON_SLOTS (SOON_SLOTS)
  ) u_rfcsb (
      .clk              (clk),
      .rst_n            (rst_n),
      .option_wait      (after_rfcsb),
      .option_wait_last (after_rfcsb),
      .option_until_last(until_rfcsb),
      .option_hit       (refsb_hit),
      .wait_slots       (rfcsb_wait),
      .wait_last        (),
      .ok               (rfcsb_ok)
  );

  // ACT to PRE, tRAS
  thb_timing_counter #(
      .WIDTH      (WIDTH),
      .NUM_OPTIONS(NUM_SLOTS),
      .NUM_LIMITS (NUM_SLOTS),
      .SOON_SLOTS (SOON_SLOTS)
  ) u_ras (
      .clk              (clk),
      .rst_n            (rst_n),
      .option_wait      (after_ras),
      .option_wait_last (after_ras),
      .option_until_last(until_ras),
      .option_hit       (act_hit),
      .wait_slots       (ras_wait),
      .wait_last        (ras_last),
      .ok               (ras_ok)
  );

  // RD and WR to PRE, tRTP and write recovery
  thb_timing_counter #(
      .WIDTH      (WIDTH),
      .NUM_OPTIONS(2 * NUM_SLOTS),
      .NUM_LIMITS (NUM_SLOTS),
      .SOON_SLOTS (SOON_SLOTS)
  ) u_column_pre (
      .clk              (clk),
      .rst_n            (rst_n),
      .option_wait      ({after_write, after_rtp}),
      .option_wait_last ({after_write, after_rtp}),
      .option_until_last({until_write, until_rtp}),
      .option_hit       ({wr_hit, rd_hit}),
      .wait_slots       (column_pre_wait),
      .wait_last        (column_pre_last),
      .ok               (column_pre_ok)
  );

  // ACT to column commands, tRCD
  thb_timing_counter #(
      .WIDTH      (WIDTH),
      .NUM_OPTIONS(NUM_SLOTS),
      .NUM_LIMITS (NUM_SLOTS),
      .SOON_SLOTS (SOON_SLOTS)
  ) u_rcd (
      .clk              (clk),
      .rst_n            (rst_n),
      .option_wait      (after_rcd),
      .option_wait_last (after_rcd),
      .option_until_last(until_rcd),
      .option_hit       (act_hit),
      .wait_slots       (rcd_wait),
      .wait_last        (),
      .ok               (rcd_ok)
  );

  // ACT after another bank's ACT or REFSB, tRRD and tRREFD
  thb_timing_counter #(
      .WIDTH      (WIDTH),
      .NUM_OPTIONS(2 * NUM_SLOTS),
      .NUM_LIMITS (NUM_SLOTS),
      .SOON_SLOTS (SOON_SLOTS)
  ) u_act_spacing (
      .clk              (clk),
      .rst_n            (rst_n),
      .option_wait      ({after_rrefd, after_rrd}),
      .option_wait_last ({after_rrefd, after_rrd}),
      .option_until_last({until_rrefd, until_rrd}),
      .option_hit       ({refsb_other_hit, act_other_hit}),
      .wait_slots       (act_spacing_wait),
      .wait_last        (),
      .ok               (act_spacing_ok)
  );

  // REFSB after another bank's ACT or REFSB, tRREFD
  thb_timing_counter #(
      .WIDTH      (WIDTH),
      .NUM_OPTIONS(NUM_SLOTS),
      .NUM_LIMITS (NUM_SLOTS),
      .SOON_SLOTS (SOON_SLOTS)
  ) u_refsb_spacing (
      .clk              (clk),
      .rst_n            (rst_n),
      .option_wait      (after_rrefd),
      .option_wait_last (after_rrefd),
      .option_until_last(until_rrefd),
      .option_hit       (refsb_other_hit | act_other_hit),
      .wait_slots       (refsb_spacing_wait),
      .wait_last        (),
      .ok               (refsb_spacing_ok)
  );

`ifndef SYNTHESIS
  // assertions sample rst_n on the clock, the flops use it asynchronously
  // verilator lint_off SYNCASYNCNET
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_check
    a_act_needs_closed :
    assert property (@(posedge clk) disable iff (!rst_n) act_hit[s] |-> !open_before[s]);

    a_column_needs_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rd_hit[s] || wr_hit[s] || rda_hit[s] || wra_hit[s]) |-> open_before[s]);

    a_refsb_needs_closed :
    assert property (@(posedge clk) disable iff (!rst_n) refsb_hit[s] |-> !open_before[s]);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
