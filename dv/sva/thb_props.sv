module thb_props
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT,
    parameter type axi_req_t = thb_axi_req_t,
    parameter type axi_rsp_t = thb_axi_rsp_t,
    parameter int unsigned RESPONSE_LIMIT = 20000
) (
    input logic                                                                   clk,
    input logic                                                                   rst_n,
    input axi_req_t                                                               axi_req,
    input axi_rsp_t                                                               axi_rsp,
    input thb_rcfg_t                                                              rcfg,
    input logic                                                                   init_done,
    input thb_ref_stat_t                                                          ref_stat,
    input thb_row_slot_t [   NUM_SLOTS-1:0]                                       issue_row,
    input thb_col_slot_t [   NUM_SLOTS-1:0]                                       issue_col,
    input thb_col_cand_t [NUM_COL_CAND-1:0]                                       col_cand,
    input logic          [NUM_COL_CAND-1:0]                                       col_issue,
    input logic          [      NUM_PC-1:0][CFG.NUM_BANKS-1:0]                    bank_open,
    input logic          [      NUM_PC-1:0][CFG.NUM_BANKS-1:0][CFG.ROW_WIDTH-1:0] bank_row,
    input thb_power_e                                                             power
);

  localparam int unsigned ID_WIDTH = CFG.AXI_ID_WIDTH;

  // The port can hold one burst more than its acceptance limit in its address register, so the
  // tables are sized with room to spare.
  localparam int unsigned READ_SLOTS = 128;
  localparam int unsigned WRITE_SLOTS = 64;

  // command timing and tFAW
  // Ages are 12 bits so that every register value, tXS and WL + 2 + tWR included, fits below
  // the saturation value.
  logic [NUM_SLOTS-1:0][MAX_ROW_WIDTH-1:0] issue_col_row;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      issue_col_row[s] = '0;
      for (int j = 0; j < NUM_COL_CAND; j++) begin
        if (col_issue[j] && col_cand[j].cmd == issue_col[s].cmd && col_cand[j].pc == issue_col[s].pc
            && col_cand[j].bank == issue_col[s].bank && col_cand[j].col == issue_col[s].col) begin
          issue_col_row[s] = col_cand[j].row;
        end
      end
    end
  end

  thb_timing_monitor #(
      .NB       (CFG.NUM_BANKS),
      .RW       (CFG.ROW_WIDTH),
      .AGE_WIDTH(12),
      .AGE_NEVER(2047)
  ) u_timing_monitor (
      .clk          (clk),
      .rst_n        (rst_n),
      .timing       (rcfg.timing),
      .issue_row    (issue_row),
      .issue_col    (issue_col),
      .issue_col_row(issue_col_row),
      .bank_open    (bank_open),
      .bank_row     (bank_row),
      .power        (power)
  );

  // refresh debt
  // The limits are promised while REF_EN stays set, so the check is armed at init done and again
  // when REF_EN is set with no debt, and disarmed when REF_EN clears or the shutdown has stopped
  // all commands.
  logic              debt_armed;
  logic [NUM_PC-1:0] debt_over;
  logic [NUM_PC-1:0] debt_under;
  logic              debt_clear;

  always_comb begin
    debt_clear = 1'b1;
    for (int p = 0; p < NUM_PC; p++) begin
      logic signed [DEBT_WIDTH:0] debt;
      debt          = {ref_stat.debt[p][DEBT_WIDTH-1], ref_stat.debt[p]};
      debt_over[p]  = debt > $signed({2'b00, rcfg.refresh.postpone});
      debt_under[p] = debt < -$signed({2'b00, rcfg.refresh.pull_in});
      debt_clear    = debt_clear && debt <= 0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_armed <= 1'b0;
    end else if (!rcfg.refresh.enable || !init_done || ref_stat.shutdown_done) begin
      debt_armed <= 1'b0;
    end else if (debt_clear) begin
      debt_armed <= 1'b1;
    end
  end

  a_debt_limit :
  assert property (@(posedge clk) disable iff (!rst_n) debt_armed |-> debt_over == '0);

  a_pull_in_limit :
  assert property (@(posedge clk) disable iff (!rst_n) debt_armed |-> debt_under == '0);

  // bursts in flight
  // The open bursts are kept per ID in AR order and in AW order. Each handshake is checked at the
  // clock edge that takes it, and the outcome is registered for the assertions below, which
  // therefore report one cycle after the handshake.
  logic ar_fire;
  logic aw_fire;
  logic w_last_fire;
  logic r_fire;
  logic b_fire;

  assign ar_fire     = axi_req.ar_valid && axi_rsp.ar_ready;
  assign aw_fire     = axi_req.aw_valid && axi_rsp.aw_ready;
  assign w_last_fire = axi_req.w_valid && axi_rsp.w_ready && axi_req.w.last;
  assign r_fire      = axi_rsp.r_valid && axi_req.r_ready;
  assign b_fire      = axi_rsp.b_valid && axi_req.b_ready;

  typedef struct {
    int unsigned     beats;
    int unsigned     taken;
    longint unsigned start;
  } read_t;

  typedef struct {
    logic [ID_WIDTH-1:0] id;
    longint unsigned     order;
    longint unsigned     start;
  } write_t;

  read_t           reads        [logic [ID_WIDTH-1:0]][$];
  write_t          writes       [$];
  longint unsigned cycle;
  longint unsigned aw_count;
  longint unsigned w_count;
  logic            r_stray;
  logic            r_last_wrong;
  logic            b_stray;
  logic            b_wrong_id;
  logic            b_early;
  logic            overdue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      cycle        <= 0;
      aw_count     <= 0;
      w_count      <= 0;
      r_stray      <= 1'b0;
      r_last_wrong <= 1'b0;
      b_stray      <= 1'b0;
      b_wrong_id   <= 1'b0;
      b_early      <= 1'b0;
      overdue      <= 1'b0;
    end else begin
      logic [ID_WIDTH-1:0] id;
      logic                late;

      r_stray      <= 1'b0;
      r_last_wrong <= 1'b0;
      b_stray      <= 1'b0;
      b_wrong_id   <= 1'b0;
      b_early      <= 1'b0;

      // R beat of the oldest open burst of its ID
      id = axi_rsp.r.id[ID_WIDTH-1:0];
      if (r_fire) begin
        if (!reads.exists(id) || reads[id].size() == 0) begin
          r_stray <= 1'b1;
        end else begin
          reads[id][0].taken++;
          r_last_wrong <= axi_rsp.r.last != (reads[id][0].taken == reads[id][0].beats);
          if (axi_rsp.r.last) void'(reads[id].pop_front());
          if (reads[id].size() == 0) reads.delete(id);
        end
      end
      if (ar_fire) begin
        reads[axi_req.ar.id[ID_WIDTH-1:0]].push_back('{beats: int'(axi_req.ar.len) + 1, taken: 0,
                                                     start: cycle});
      end

      // B of the oldest open write burst
      if (b_fire) begin
        if (writes.size() == 0) begin
          b_stray <= 1'b1;
        end else begin
          b_wrong_id <= axi_rsp.b.id[ID_WIDTH-1:0] != writes[0].id;
          b_early    <= writes[0].order >= w_count;
          void'(writes.pop_front());
        end
      end
      if (aw_fire) begin
        writes.push_back('{id: axi_req.aw.id[ID_WIDTH-1:0], order: aw_count, start: cycle});
        aw_count <= aw_count + 1;
      end
      if (w_last_fire) w_count <= w_count + 1;

      // the oldest burst of each ID and the oldest write are the ones that can be overdue
      late = 1'b0;
      foreach (reads[key]) late = late || cycle - reads[key][0].start > longint'(RESPONSE_LIMIT);
      if (writes.size() != 0) late = late || cycle - writes[0].start > longint'(RESPONSE_LIMIT);
      overdue <= late;
      cycle   <= cycle + 1;
    end
  end

  // every accepted burst returns once, to its own ID, in its own order
  a_r_to_own_burst :
  assert property (@(posedge clk) disable iff (!rst_n) !r_stray);

  a_r_last_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !r_last_wrong);

  a_b_to_open_burst :
  assert property (@(posedge clk) disable iff (!rst_n) !b_stray);

  a_b_in_aw_order :
  assert property (@(posedge clk) disable iff (!rst_n) !b_wrong_id);

  a_b_after_last_w :
  assert property (@(posedge clk) disable iff (!rst_n) !b_early);

  a_nothing_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !overdue);

endmodule

bind thb_top thb_props #(
    .CFG      (CFG),
    .axi_req_t(type (axi_req)),
    .axi_rsp_t(type (axi_rsp))
) u_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .axi_req  (axi_req),
    .axi_rsp  (axi_rsp),
    .rcfg     (rcfg),
    .init_done(init_done),
    .ref_stat (ref_stat),
    .issue_row(issue_row),
    .issue_col(issue_col),
    .col_cand (col_cand),
    .col_issue(col_issue),
    .bank_open(bank_open),
    .bank_row (bank_row),
    .power    (u_timing.power)
);
