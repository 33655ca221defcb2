module thb_timing_check
  import thb_pkg::*;
#(
    parameter thb_cfg_t    CFG = THB_CFG_DEFAULT,
    parameter int unsigned CW  = LONG_TIMING_WIDTH + 1
) (
    input logic                                                        clk,
    input logic                                                        rst_n,
    input thb_rcfg_t                                                   rcfg,
    input thb_row_cand_t [NUM_ROW_CAND-1:0]                            row_cand,
    input thb_col_cand_t [NUM_COL_CAND-1:0]                            col_cand,
    input logic          [NUM_ROW_CAND-1:0][    NUM_SLOTS-1:0]         row_ok,
    input logic          [NUM_COL_CAND-1:0][    NUM_SLOTS-1:0]         col_ok,
    input thb_row_slot_t [   NUM_SLOTS-1:0]                            issue_row,
    input thb_col_slot_t [   NUM_SLOTS-1:0]                            issue_col,
    input logic          [      NUM_PC-1:0][CFG.NUM_BANKS-1:0]         bank_open,
    input logic          [      NUM_PC-1:0][CFG.NUM_BANKS-1:0][CW-1:0] bank_rc_wait,
    input logic          [      NUM_PC-1:0][CFG.NUM_BANKS-1:0][CW-1:0] bank_rp_wait,
    input logic          [      NUM_PC-1:0][CFG.NUM_BANKS-1:0][CW-1:0] bank_rfcsb_wait,
    input logic          [      NUM_PC-1:0][CFG.NUM_BANKS-1:0][CW-1:0] bank_ras_wait,
    input logic          [      NUM_PC-1:0][CFG.NUM_BANKS-1:0][CW-1:0] bank_column_pre_wait,
    input logic          [      NUM_PC-1:0][CFG.NUM_BANKS-1:0][CW-1:0] bank_rcd_wait,
    input logic          [      NUM_PC-1:0][CFG.NUM_BANKS-1:0][CW-1:0] bank_act_spacing_wait,
    input logic          [      NUM_PC-1:0][CFG.NUM_BANKS-1:0][CW-1:0] bank_refsb_spacing_wait,
    input logic          [      NUM_PC-1:0][           CW-1:0]         pc_faw_wait,
    input logic          [      NUM_PC-1:0][           CW-1:0]         pc_read_wait,
    input logic          [      NUM_PC-1:0][           CW-1:0]         pc_write_wait,
    input logic          [      NUM_PC-1:0][           CW-1:0]         pc_ref_wait,
    input logic          [          CW-1:0]                            power_wait,
    input logic          [          CW-1:0]                            mode_wait,
    input logic          [          CW-1:0]                            entry_wait,
    input thb_power_e                                                  power
);

  localparam int unsigned NB = CFG.NUM_BANKS;
  localparam int unsigned RW = CFG.ROW_WIDTH;
  localparam int unsigned BANK_WIDTH = $clog2(NB);

  // assertions sample rst_n on the clock, the flops use it asynchronously
  // verilator lint_off SYNCASYNCNET
  logic       [   NUM_SLOTS-1:0]                        ref_row_legal;
  logic       [   NUM_SLOTS-1:0]                        ref_col_legal;
  logic       [   NUM_SLOTS-1:0]                        ref_faw_legal;
  logic       [   NUM_SLOTS-1:0]                        ref_row_match;
  logic       [NUM_ROW_CAND-1:0][NUM_SLOTS-1:0]         ref_row_cand_legal;
  logic       [NUM_COL_CAND-1:0][NUM_SLOTS-1:0]         ref_col_cand_legal;
  logic       [      NUM_PC-1:0][       NB-1:0]         ref_open;
  logic       [      NUM_PC-1:0][       NB-1:0][RW-1:0] ref_row;
  logic       [      NUM_PC-1:0][       NB-1:0][CW-1:0] ref_bank_rc_wait;
  logic       [      NUM_PC-1:0][       NB-1:0][CW-1:0] ref_bank_rp_wait;
  logic       [      NUM_PC-1:0][       NB-1:0][CW-1:0] ref_bank_rfcsb_wait;
  logic       [      NUM_PC-1:0][       NB-1:0][CW-1:0] ref_bank_ras_wait;
  logic       [      NUM_PC-1:0][       NB-1:0][CW-1:0] ref_bank_column_pre_wait;
  logic       [      NUM_PC-1:0][       NB-1:0][CW-1:0] ref_bank_rcd_wait;
  logic       [      NUM_PC-1:0][       NB-1:0][CW-1:0] ref_bank_act_spacing_wait;
  logic       [      NUM_PC-1:0][       NB-1:0][CW-1:0] ref_bank_refsb_spacing_wait;
  logic       [      NUM_PC-1:0][       CW-1:0]         ref_pc_faw_wait;
  logic       [      NUM_PC-1:0][       CW-1:0]         ref_pc_read_wait;
  logic       [      NUM_PC-1:0][       CW-1:0]         ref_pc_write_wait;
  logic       [      NUM_PC-1:0][       CW-1:0]         ref_pc_ref_wait;
  logic       [          CW-1:0]                        ref_power_wait;
  logic       [          CW-1:0]                        ref_mode_wait;
  logic       [          CW-1:0]                        ref_entry_wait;
  thb_power_e                                           ref_power;
  logic                                                 timing_legal;

  thb_timing_ref #(
      .CFG  (CFG),
      .WIDTH(CW)
  ) u_ref (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rcfg                   (rcfg),
      .row_cand               (row_cand),
      .col_cand               (col_cand),
      .issue_row              (issue_row),
      .issue_col              (issue_col),
      .row_legal              (ref_row_legal),
      .col_legal              (ref_col_legal),
      .faw_legal              (ref_faw_legal),
      .row_cand_legal         (ref_row_cand_legal),
      .col_cand_legal         (ref_col_cand_legal),
      .open                   (ref_open),
      .row                    (ref_row),
      .bank_rc_wait           (ref_bank_rc_wait),
      .bank_rp_wait           (ref_bank_rp_wait),
      .bank_rfcsb_wait        (ref_bank_rfcsb_wait),
      .bank_ras_wait          (ref_bank_ras_wait),
      .bank_column_pre_wait   (ref_bank_column_pre_wait),
      .bank_rcd_wait          (ref_bank_rcd_wait),
      .bank_act_spacing_wait  (ref_bank_act_spacing_wait),
      .bank_refsb_spacing_wait(ref_bank_refsb_spacing_wait),
      .pc_faw_wait            (ref_pc_faw_wait),
      .pc_read_wait           (ref_pc_read_wait),
      .pc_write_wait          (ref_pc_write_wait),
      .pc_ref_wait            (ref_pc_ref_wait),
      .power_wait             (ref_power_wait),
      .mode_wait              (ref_mode_wait),
      .entry_wait             (ref_entry_wait),
      .power                  (ref_power)
  );

  // an issued column command carries no row, so its row is taken from the matching candidate
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      ref_row_match[s] = 1'b0;
      for (int j = 0; j < NUM_COL_CAND; j++) begin
        if (col_cand[j].valid && (col_cand[j].cmd == issue_col[s].cmd)
            && (col_cand[j].pc == issue_col[s].pc) && (col_cand[j].bank == issue_col[s].bank)
            && (col_cand[j].col == issue_col[s].col) && (32'(issue_col[s].bank) < NB)
            && ref_open[issue_col[s].pc][issue_col[s].bank[BANK_WIDTH-1:0]]
            && (ref_row[issue_col[s].pc][issue_col[s].bank[BANK_WIDTH-1:0]]
                == col_cand[j].row[RW-1:0])) begin
          ref_row_match[s] = 1'b1;
        end
      end
    end
  end

  assign timing_legal = (rcfg.timing.trcd >= 2) && (rcfg.timing.trp >= 2) && (rcfg.timing.tras >= 2)
                      && (rcfg.timing.trc >= 2) && (rcfg.timing.trrd >= 2) && (rcfg.timing.tfaw >= 2)
                      && (rcfg.timing.tccd >= 2) && (rcfg.timing.twtr >= 2) && (rcfg.timing.trtw >= 2)
                      && (rcfg.timing.twr >= 2) && (rcfg.timing.trtp >= 2) && (rcfg.timing.wl >= 2)
                      && (rcfg.timing.rl >= 2) && (rcfg.timing.trrefd >= 2) && (rcfg.timing.txp >= 2)
                      && (rcfg.timing.tcke >= 2) && (rcfg.timing.tmrd >= 2) && (rcfg.timing.trfc >= 2)
                      && (rcfg.timing.trfcsb >= 2) && (rcfg.timing.txs >= 2);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_issue_check
    a_row_issue_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_row[s].cmd != ROW_NOP |-> ref_row_legal[s])
    else $error("illegal %s in slot %0d", issue_row[s].cmd.name(), s);

    a_col_issue_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_col[s].cmd != COL_NOP |-> ref_col_legal[s])
    else $error("illegal %s in slot %0d", issue_col[s].cmd.name(), s);

    a_four_act_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_row[s].cmd == ROW_ACT |-> ref_faw_legal[s]);

    a_column_open_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_col[s].cmd inside {COL_RD, COL_RDA, COL_WR, COL_WRA} |-> ref_row_match[s]);

    a_timing_minimum :
    assert property (@(posedge clk) disable iff (!rst_n)
        (issue_row[s].cmd != ROW_NOP) || (issue_col[s].cmd != COL_NOP) |-> timing_legal);

    for (genvar i = 0; i < NUM_ROW_CAND; i++) begin : g_row
      a_row_ok_safe :
      assert property (@(posedge clk) disable iff (!rst_n) row_ok[i][s] |-> ref_row_cand_legal[i][s]);
    end

    for (genvar j = 0; j < NUM_COL_CAND; j++) begin : g_col
      a_col_ok_safe :
      assert property (@(posedge clk) disable iff (!rst_n) col_ok[j][s] |-> ref_col_cand_legal[j][s]);
    end
  end

  a_bank_state :
  assert property (@(posedge clk) disable iff (!rst_n) bank_open == ref_open);

  a_bank_counters :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_rc_wait == ref_bank_rc_wait) &&
      (bank_rp_wait == ref_bank_rp_wait) &&
      (bank_rfcsb_wait == ref_bank_rfcsb_wait) &&
      (bank_ras_wait == ref_bank_ras_wait) &&
      (bank_column_pre_wait == ref_bank_column_pre_wait) &&
      (bank_rcd_wait == ref_bank_rcd_wait) &&
      (bank_act_spacing_wait == ref_bank_act_spacing_wait) &&
      (bank_refsb_spacing_wait == ref_bank_refsb_spacing_wait));

  a_pc_counters :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pc_faw_wait == ref_pc_faw_wait) && (pc_read_wait == ref_pc_read_wait)
      && (pc_write_wait == ref_pc_write_wait) && (pc_ref_wait == ref_pc_ref_wait));

  a_channel_counters :
  assert property (@(posedge clk) disable iff (!rst_n)
      (power_wait == ref_power_wait) && (mode_wait == ref_mode_wait)
      && (entry_wait == ref_entry_wait) && (power == ref_power));
  // verilator lint_on SYNCASYNCNET

endmodule

// the reference and its checks sit beside every timing engine
bind thb_timing thb_timing_check #(
    .CFG(CFG),
    .CW (CW)
) u_check (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .rcfg                   (rcfg),
    .row_cand               (row_cand),
    .col_cand               (col_cand),
    .row_ok                 (row_ok),
    .col_ok                 (col_ok),
    .issue_row              (issue_row),
    .issue_col              (issue_col),
    .bank_open              (bank_open),
    .bank_rc_wait           (bank_rc_wait),
    .bank_rp_wait           (bank_rp_wait),
    .bank_rfcsb_wait        (bank_rfcsb_wait),
    .bank_ras_wait          (bank_ras_wait),
    .bank_column_pre_wait   (bank_column_pre_wait),
    .bank_rcd_wait          (bank_rcd_wait),
    .bank_act_spacing_wait  (bank_act_spacing_wait),
    .bank_refsb_spacing_wait(bank_refsb_spacing_wait),
    .pc_faw_wait            (pc_faw_wait),
    .pc_read_wait           (pc_read_wait),
    .pc_write_wait          (pc_write_wait),
    .pc_ref_wait            (pc_ref_wait),
    .power_wait             (power_wait),
    .mode_wait              (mode_wait),
    .entry_wait             (entry_wait),
    .power                  (power)
);
