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

  localparam int unsigned RP_LIMITS = NUM_SLOTS + 1;

  // the auto-precharge options have their limit compares formed here
  localparam logic [RP_OPTIONS-1:0] RP_GIVEN = {{(2 * NUM_SLOTS) {1'b1}}, {NUM_SLOTS{1'b0}}};

  typedef logic [NUM_SLOTS-1:0][RP_LIMITS-1:0] slot_fits_t;

  logic       [    NUM_SLOTS-1:0]            open_before;
  logic       [    NUM_SLOTS-1:0]            precharge_hit;
  logic                                      open_next;
  logic       [CFG.ROW_WIDTH-1:0]            row_next;

  logic       [    NUM_SLOTS-1:0]            ras_ok;
  logic       [    NUM_SLOTS-1:0]            column_pre_ok;
  logic       [    NUM_SLOTS-1:0][WIDTH-1:0] after_rda;
  logic       [    NUM_SLOTS-1:0][WIDTH-1:0] after_wra;
  slot_fits_t                                rda_fits;
  slot_fits_t                                wra_fits;
  logic       [    NUM_SLOTS-1:0][WIDTH-1:0] after_rda_last;
  logic       [    NUM_SLOTS-1:0][WIDTH-1:0] after_wra_last;
  logic       [    NUM_SLOTS-1:0][WIDTH-1:0] until_rda_last;
  logic       [    NUM_SLOTS-1:0][WIDTH-1:0] until_wra_last;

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
  // recovery of an earlier WR, which can still be running when an RDA issues after tWTR. The tRP
  // counter selects its option a cycle after the hit, so the terms of the option are registered
  // in every cycle. Each wait plus tRP is registered apart from the compare, which keeps the
  // adders beside the compare rather than behind it.
  logic                 ras_later;
  logic [NUM_SLOTS-1:0] rda_own;
  logic [NUM_SLOTS-1:0] wra_own;
  logic                 ras_later_q;
  logic [NUM_SLOTS-1:0] rda_own_q;
  logic [NUM_SLOTS-1:0] wra_own_q;
  logic [    WIDTH-1:0] ras_rp_q;
  logic [    WIDTH-1:0] ras_rp_until_q;
  logic [    WIDTH-1:0] column_rp_q;
  logic [    WIDTH-1:0] column_rp_until_q;
  logic [    WIDTH-1:0] later_rp;
  logic [    WIDTH-1:0] later_rp_until;

  assign pre_ok    = ras_ok & column_pre_ok;
  assign ras_later = ras_wait > column_pre_wait;

  always_comb begin
    later_rp       = ras_later_q ? ras_rp_q : column_rp_q;
    later_rp_until = ras_later_q ? ras_rp_until_q : column_rp_until_q;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      rda_own[s] = (ras_wait <= until_rtp[s]) && (column_pre_wait <= until_rtp[s]);
      wra_own[s] = (ras_wait <= until_write[s]) && (column_pre_wait <= until_write[s]);
      after_rda[s]      = rda_own[s] ? after_rtp_rp[s] : ras_later ? ras_wait + trp_minus_two
                        : column_pre_wait + trp_minus_two;
      after_wra[s]      = wra_own[s] ? after_write_rp[s] : ras_later ? ras_wait + trp_minus_two
                        : column_pre_wait + trp_minus_two;
      after_rda_last[s] = rda_own_q[s] ? after_rtp_rp[s] : later_rp;
      after_wra_last[s] = wra_own_q[s] ? after_write_rp[s] : later_rp;
      until_rda_last[s] = rda_own_q[s] ? until_rtp_rp[s] : later_rp_until;
      until_wra_last[s] = wra_own_q[s] ? until_write_rp[s] : later_rp_until;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_later_q       <= 1'b0;
      rda_own_q         <= '0;
      wra_own_q         <= '0;
      ras_rp_q          <= '0;
      ras_rp_until_q    <= WIDTH'(NUM_SLOTS);
      column_rp_q       <= '0;
      column_rp_until_q <= WIDTH'(NUM_SLOTS);
    end else begin
      ras_later_q       <= ras_later;
      rda_own_q         <= rda_own;
      wra_own_q         <= wra_own;
      ras_rp_q          <= ras_wait + trp_minus_two;
      ras_rp_until_q    <= ras_wait + trp;
      column_rp_q       <= column_pre_wait + trp_minus_two;
      column_rp_until_q <= column_pre_wait + trp;
    end
  end

  // The ok bits of an auto-precharge compare the two waits with the limit less tRP rather than
  // their sum with the limit, which keeps the adder off the counter loop.
  function automatic logic [WIDTH-1:0] rp_limit(input int unsigned index);
    return (index < NUM_SLOTS) ? WIDTH'(index) : WIDTH'(SOON_SLOTS);
  endfunction

  function automatic slot_fits_t auto_precharge_fits(
      input logic [WIDTH-1:0] ras, input logic [WIDTH-1:0] column_pre, input logic [WIDTH-1:0] rp,
      input logic [NUM_SLOTS-1:0] own_first, input logic [NUM_SLOTS-1:0][WIDTH-1:0] own_rp);
    slot_fits_t result;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int k = 0; k < RP_LIMITS; k++) begin
        logic             room_ok;
        logic [WIDTH-1:0] room;
        room_ok = rp <= rp_limit(k);
        room = rp_limit(k) - rp;
        result[s][k] = own_first[s] ? own_rp[s] <= rp_limit(k) :
            room_ok && (ras <= room) && (column_pre <= room);
      end
    end
    return result;
  endfunction

  assign rda_fits = auto_precharge_fits(
      ras_wait, column_pre_wait, trp_minus_two, rda_own, after_rtp_rp
  );
  assign wra_fits = auto_precharge_fits(
      ras_wait, column_pre_wait, trp_minus_two, wra_own, after_write_rp
  );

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
      .option_fits      ('0),
      .option_wait_last (after_rc),
      .option_until_last(until_rc),
      .option_hit       (act_hit),
      .wait_slots       (rc_wait),
      .ok               (rc_ok)
  );

  // precharge to ACT, REF, REFSB, MRS and SRE, tRP
  thb_timing_counter #(
      .WIDTH      (WIDTH),
      .NUM_OPTIONS(RP_OPTIONS),
      .NUM_LIMITS (RP_LIMITS),
      .SOON_SLOTS (SOON_SLOTS),
      .GIVEN_FITS (RP_GIVEN)
  ) u_rp (
      .clk              (clk),
      .rst_n            (rst_n),
      .option_wait      ({after_wra, after_rda, after_rp}),
      .option_fits      ({wra_fits, rda_fits, {(NUM_SLOTS * RP_LIMITS) {1'b0}}}),
      .option_wait_last ({after_wra_last, after_rda_last, after_rp}),
      .option_until_last({until_wra_last, until_rda_last, until_rp}),
      .option_hit       ({wra_hit, rda_hit, precharge_hit}),
      .wait_slots       (rp_wait),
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
      .option_fits      ('0),
      .option_wait_last (after_rfcsb),
      .option_until_last(until_rfcsb),
      .option_hit       (refsb_hit),
      .wait_slots       (rfcsb_wait),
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
      .option_fits      ('0),
      .option_wait_last (after_ras),
      .option_until_last(until_ras),
      .option_hit       (act_hit),
      .wait_slots       (ras_wait),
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
      .option_fits      ('0),
      .option_wait_last ({after_write, after_rtp}),
      .option_until_last({until_write, until_rtp}),
      .option_hit       ({wr_hit, rd_hit}),
      .wait_slots       (column_pre_wait),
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
      .option_fits      ('0),
      .option_wait_last (after_rcd),
      .option_until_last(until_rcd),
      .option_hit       (act_hit),
      .wait_slots       (rcd_wait),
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
      .option_fits      ('0),
      .option_wait_last ({after_rrefd, after_rrd}),
      .option_until_last({until_rrefd, until_rrd}),
      .option_hit       ({refsb_other_hit, act_other_hit}),
      .wait_slots       (act_spacing_wait),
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
      .option_fits      ('0),
      .option_wait_last (after_rrefd),
      .option_until_last(until_rrefd),
      .option_hit       (refsb_other_hit | act_other_hit),
      .wait_slots       (refsb_spacing_wait),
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
