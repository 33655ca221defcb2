module thb_timing
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT
) (
    input  logic                                                                   clk,
    input  logic                                                                   rst_n,
    // only the timing registers are read here
    // verilator lint_off UNUSEDSIGNAL
    input  thb_rcfg_t                                                              rcfg,
    // verilator lint_on UNUSEDSIGNAL
    input  thb_row_cand_t [NUM_ROW_CAND-1:0]                                       row_cand,
    input  thb_col_cand_t [NUM_COL_CAND-1:0]                                       col_cand,
    output logic          [NUM_ROW_CAND-1:0][    NUM_SLOTS-1:0]                    row_ok,
    output logic          [NUM_COL_CAND-1:0][    NUM_SLOTS-1:0]                    col_ok,
    output logic          [    NUM_CAND-1:0][     NUM_CAND-1:0]                    pair_cross,
    output logic          [NUM_ROW_CAND-1:0][ NUM_COL_CAND-1:0]                    pair_same,
    input  thb_row_slot_t [   NUM_SLOTS-1:0]                                       issue_row,
    input  thb_col_slot_t [   NUM_SLOTS-1:0]                                       issue_col,
    output logic          [      NUM_PC-1:0][CFG.NUM_BANKS-1:0]                    bank_open,
    output logic          [      NUM_PC-1:0][CFG.NUM_BANKS-1:0][CFG.ROW_WIDTH-1:0] bank_row,
    output logic          [      NUM_PC-1:0][CFG.NUM_BANKS-1:0]                    act_soon
);

  localparam int unsigned NB = CFG.NUM_BANKS;
  localparam int unsigned RW = CFG.ROW_WIDTH;
  localparam int unsigned BANK_WIDTH = $clog2(NB);
  localparam int unsigned CW = LONG_TIMING_WIDTH + 1;

  // The ACT pick reads act_soon two cycles before its candidate register can offer the ACT, so
  // the horizon is the last slot of the cycle after next.
  localparam int unsigned SOON_SLOTS = 3 * NUM_SLOTS - 1;

  typedef logic [NUM_SLOTS-1:0][CW-1:0] slot_wait_t;

  // no command before the derived delays have loaded
  localparam int unsigned RESET_SLOTS = 2 * NUM_SLOTS;

  // derived delays
  slot_wait_t after_rp;
  slot_wait_t until_rp;
  slot_wait_t after_rc;
  slot_wait_t until_rc;
  slot_wait_t after_rfcsb;
  slot_wait_t until_rfcsb;
  slot_wait_t after_ras;
  slot_wait_t until_ras;
  slot_wait_t after_rtp;
  slot_wait_t until_rtp;
  slot_wait_t after_write;
  slot_wait_t until_write;
  slot_wait_t after_rcd;
  slot_wait_t until_rcd;
  slot_wait_t after_rrd;
  slot_wait_t until_rrd;
  slot_wait_t after_rrefd;
  slot_wait_t until_rrefd;
  slot_wait_t after_faw;
  slot_wait_t after_ccd;
  slot_wait_t until_ccd;
  slot_wait_t after_write_read;
  slot_wait_t until_write_read;
  slot_wait_t after_read_write;
  slot_wait_t until_read_write;
  slot_wait_t after_rfc;
  slot_wait_t until_rfc;
  slot_wait_t after_mrd;
  slot_wait_t until_mrd;
  slot_wait_t after_xp;
  slot_wait_t until_xp;
  slot_wait_t after_xs;
  slot_wait_t until_xs;
  slot_wait_t after_cke;
  slot_wait_t until_cke;
  slot_wait_t after_read_done;
  slot_wait_t until_read_done;
  logic [CW-1:0] trp;
  logic [CW-1:0] trp_minus_two;
  slot_wait_t after_rtp_rp;
  slot_wait_t until_rtp_rp;
  slot_wait_t after_write_rp;
  slot_wait_t until_write_rp;

  thb_timing_delays #(
      .CW(CW)
  ) u_delays (
      .clk(clk),
      .rst_n(rst_n),
      .registers(rcfg.timing),
      .after_rp(after_rp),
      .until_rp(until_rp),
      .after_rc(after_rc),
      .until_rc(until_rc),
      .after_rfcsb(after_rfcsb),
      .until_rfcsb(until_rfcsb),
      .after_ras(after_ras),
      .until_ras(until_ras),
      .after_rtp(after_rtp),
      .until_rtp(until_rtp),
      .after_write(after_write),
      .until_write(until_write),
      .after_rcd(after_rcd),
      .until_rcd(until_rcd),
      .after_rrd(after_rrd),
      .until_rrd(until_rrd),
      .after_rrefd(after_rrefd),
      .until_rrefd(until_rrefd),
      .after_faw(after_faw),
      .after_ccd(after_ccd),
      .until_ccd(until_ccd),
      .after_write_read(after_write_read),
      .until_write_read(until_write_read),
      .after_read_write(after_read_write),
      .until_read_write(until_read_write),
      .after_rfc(after_rfc),
      .until_rfc(until_rfc),
      .after_mrd(after_mrd),
      .until_mrd(until_mrd),
      .after_xp(after_xp),
      .until_xp(until_xp),
      .after_xs(after_xs),
      .until_xs(until_xs),
      .after_cke(after_cke),
      .until_cke(until_cke),
      .after_read_done(after_read_done),
      .until_read_done(until_read_done),
      .trp(trp),
      .trp_minus_two(trp_minus_two),
      .after_rtp_rp(after_rtp_rp),
      .until_rtp_rp(until_rtp_rp),
      .after_write_rp(after_write_rp),
      .until_write_rp(until_write_rp)
  );

  // issue decode, once for all banks
  logic [   NUM_PC-1:0][NB-1:0][NUM_SLOTS-1:0] act_hit;
  logic [   NUM_PC-1:0][NB-1:0][NUM_SLOTS-1:0] close_hit;
  logic [   NUM_PC-1:0][NB-1:0][NUM_SLOTS-1:0] refsb_hit;
  logic [   NUM_PC-1:0][NB-1:0][NUM_SLOTS-1:0] rd_hit;
  logic [   NUM_PC-1:0][NB-1:0][NUM_SLOTS-1:0] wr_hit;
  logic [   NUM_PC-1:0][NB-1:0][NUM_SLOTS-1:0] rda_hit;
  logic [   NUM_PC-1:0][NB-1:0][NUM_SLOTS-1:0] wra_hit;
  logic [   NUM_PC-1:0][NB-1:0][NUM_SLOTS-1:0] act_other_hit;
  logic [   NUM_PC-1:0][NB-1:0][NUM_SLOTS-1:0] refsb_other_hit;
  logic [NUM_SLOTS-1:0][RW-1:0]                act_row;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      act_row[s] = issue_row[s].row[RW-1:0];
      for (int p = 0; p < NUM_PC; p++) begin
        logic row_pc;
        logic col_pc;
        logic row_prea;
        row_pc   = issue_row[s].pc == 1'(p);
        col_pc   = issue_col[s].pc == 1'(p);
        row_prea = row_pc && (issue_row[s].cmd == ROW_PREA);
        for (int b = 0; b < NB; b++) begin
          logic row_here;
          logic col_here;
          row_here                 = row_pc && (issue_row[s].bank == MAX_BANK_WIDTH'(b));
          col_here                 = col_pc && (issue_col[s].bank == MAX_BANK_WIDTH'(b));
          act_hit[p][b][s]         = row_here && (issue_row[s].cmd == ROW_ACT);
          close_hit[p][b][s]       = row_prea || (row_here && (issue_row[s].cmd == ROW_PRE));
          refsb_hit[p][b][s]       = row_here && (issue_row[s].cmd == ROW_REFSB);
          act_other_hit[p][b][s]   = row_pc && !row_here && (issue_row[s].cmd == ROW_ACT);
          refsb_other_hit[p][b][s] = row_pc && !row_here && (issue_row[s].cmd == ROW_REFSB);
          rd_hit[p][b][s]          = col_here && (issue_col[s].cmd == COL_RD);
          wr_hit[p][b][s]          = col_here && (issue_col[s].cmd == COL_WR);
          rda_hit[p][b][s]         = col_here && (issue_col[s].cmd == COL_RDA);
          wra_hit[p][b][s]         = col_here && (issue_col[s].cmd == COL_WRA);
        end
      end
    end
  end

  // bank state
  logic [NUM_PC-1:0][NB-1:0][  NUM_SLOTS:0] bank_rc_ok;
  logic [NUM_PC-1:0][NB-1:0][  NUM_SLOTS:0] bank_rp_ok;
  logic [NUM_PC-1:0][NB-1:0][  NUM_SLOTS:0] bank_rfcsb_ok;
  logic [NUM_PC-1:0][NB-1:0][NUM_SLOTS-1:0] bank_pre_ok;
  logic [NUM_PC-1:0][NB-1:0][NUM_SLOTS-1:0] bank_rcd_ok;
  logic [NUM_PC-1:0][NB-1:0][NUM_SLOTS-1:0] bank_act_spacing_ok;
  logic [NUM_PC-1:0][NB-1:0][NUM_SLOTS-1:0] bank_refsb_spacing_ok;
  // the waits are read by the bound reference check
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_PC-1:0][NB-1:0][       CW-1:0] bank_rc_wait;
  logic [NUM_PC-1:0][NB-1:0][       CW-1:0] bank_rp_wait;
  logic [NUM_PC-1:0][NB-1:0][       CW-1:0] bank_rfcsb_wait;
  logic [NUM_PC-1:0][NB-1:0][       CW-1:0] bank_ras_wait;
  logic [NUM_PC-1:0][NB-1:0][       CW-1:0] bank_column_pre_wait;
  logic [NUM_PC-1:0][NB-1:0][       CW-1:0] bank_rcd_wait;
  logic [NUM_PC-1:0][NB-1:0][       CW-1:0] bank_act_spacing_wait;
  logic [NUM_PC-1:0][NB-1:0][       CW-1:0] bank_refsb_spacing_wait;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar p = 0; p < NUM_PC; p++) begin : g_pc_banks
    for (genvar b = 0; b < NB; b++) begin : g_bank
      thb_timing_bank #(
          .CFG       (CFG),
          .WIDTH     (CW),
          .SOON_SLOTS(SOON_SLOTS)
      ) u_bank (
          .clk               (clk),
          .rst_n             (rst_n),
          .act_hit           (act_hit[p][b]),
          .close_hit         (close_hit[p][b]),
          .refsb_hit         (refsb_hit[p][b]),
          .rd_hit            (rd_hit[p][b]),
          .wr_hit            (wr_hit[p][b]),
          .rda_hit           (rda_hit[p][b]),
          .wra_hit           (wra_hit[p][b]),
          .act_other_hit     (act_other_hit[p][b]),
          .refsb_other_hit   (refsb_other_hit[p][b]),
          .act_row           (act_row),
          .after_rp          (after_rp),
          .after_rc          (after_rc),
          .after_rfcsb       (after_rfcsb),
          .after_ras         (after_ras),
          .after_rtp         (after_rtp),
          .after_write       (after_write),
          .after_rcd         (after_rcd),
          .after_rrd         (after_rrd),
          .after_rrefd       (after_rrefd),
          .until_rp          (until_rp),
          .until_rc          (until_rc),
          .until_rfcsb       (until_rfcsb),
          .until_ras         (until_ras),
          .until_rtp         (until_rtp),
          .until_write       (until_write),
          .until_rcd         (until_rcd),
          .until_rrd         (until_rrd),
          .until_rrefd       (until_rrefd),
          .after_rtp_rp      (after_rtp_rp),
          .after_write_rp    (after_write_rp),
          .until_rtp_rp      (until_rtp_rp),
          .until_write_rp    (until_write_rp),
          .trp               (trp),
          .trp_minus_two     (trp_minus_two),
          .open              (bank_open[p][b]),
          .row               (bank_row[p][b]),
          .rc_ok             (bank_rc_ok[p][b]),
          .rp_ok             (bank_rp_ok[p][b]),
          .rfcsb_ok          (bank_rfcsb_ok[p][b]),
          .pre_ok            (bank_pre_ok[p][b]),
          .rcd_ok            (bank_rcd_ok[p][b]),
          .act_spacing_ok    (bank_act_spacing_ok[p][b]),
          .refsb_spacing_ok  (bank_refsb_spacing_ok[p][b]),
          .rc_wait           (bank_rc_wait[p][b]),
          .rp_wait           (bank_rp_wait[p][b]),
          .rfcsb_wait        (bank_rfcsb_wait[p][b]),
          .ras_wait          (bank_ras_wait[p][b]),
          .column_pre_wait   (bank_column_pre_wait[p][b]),
          .rcd_wait          (bank_rcd_wait[p][b]),
          .act_spacing_wait  (bank_act_spacing_wait[p][b]),
          .refsb_spacing_wait(bank_refsb_spacing_wait[p][b])
      );
    end
  end

  // pseudo-channel state
  logic [NUM_PC-1:0][NUM_SLOTS-1:0] pc_faw_ok;
  logic [NUM_PC-1:0][NUM_SLOTS-1:0] pc_read_ok;
  logic [NUM_PC-1:0][NUM_SLOTS-1:0] pc_write_ok;
  logic [NUM_PC-1:0][  NUM_SLOTS:0] pc_ref_ok;
  // the waits are read by the bound reference check
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_PC-1:0][       CW-1:0] pc_faw_wait;
  logic [NUM_PC-1:0][       CW-1:0] pc_read_wait;
  logic [NUM_PC-1:0][       CW-1:0] pc_write_wait;
  logic [NUM_PC-1:0][       CW-1:0] pc_ref_wait;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar p = 0; p < NUM_PC; p++) begin : g_pc
    thb_timing_pc #(
        .PC        (p),
        .WIDTH     (CW),
        .SOON_SLOTS(SOON_SLOTS)
    ) u_pc (
        .clk             (clk),
        .rst_n           (rst_n),
        .issue_row       (issue_row),
        .issue_col       (issue_col),
        .after_faw       (after_faw),
        .after_ccd       (after_ccd),
        .after_write_read(after_write_read),
        .after_read_write(after_read_write),
        .after_rfc       (after_rfc),
        .until_ccd       (until_ccd),
        .until_write_read(until_write_read),
        .until_read_write(until_read_write),
        .until_rfc       (until_rfc),
        .faw_ok          (pc_faw_ok[p]),
        .read_ok         (pc_read_ok[p]),
        .write_ok        (pc_write_ok[p]),
        .ref_ok          (pc_ref_ok[p]),
        .faw_wait        (pc_faw_wait[p]),
        .read_wait       (pc_read_wait[p]),
        .write_wait      (pc_write_wait[p]),
        .ref_wait        (pc_ref_wait[p])
    );
  end

  // channel state
  logic       [NUM_SLOTS-1:0] chan_ok;
  logic       [  NUM_SLOTS:0] power_ok;
  logic       [NUM_SLOTS-1:0] entry_ok;
  // the waits are read by the bound reference check
  // verilator lint_off UNUSEDSIGNAL
  logic       [       CW-1:0] power_wait;
  logic       [       CW-1:0] mode_wait;
  logic       [       CW-1:0] entry_wait;
  // verilator lint_on UNUSEDSIGNAL
  thb_power_e                 power;
  logic                       row_busy;

  thb_timing_channel #(
      .CW         (CW),
      .SOON_SLOTS (SOON_SLOTS),
      .RESET_SLOTS(RESET_SLOTS)
  ) u_channel (
      .clk            (clk),
      .rst_n          (rst_n),
      .issue_row      (issue_row),
      .issue_col      (issue_col),
      .after_cke      (after_cke),
      .after_xs       (after_xs),
      .after_xp       (after_xp),
      .after_mrd      (after_mrd),
      .after_write    (after_write),
      .after_read_done(after_read_done),
      .until_cke      (until_cke),
      .until_xs       (until_xs),
      .until_xp       (until_xp),
      .until_mrd      (until_mrd),
      .until_write    (until_write),
      .until_read_done(until_read_done),
      .power          (power),
      .row_busy       (row_busy),
      .chan_ok        (chan_ok),
      .power_ok       (power_ok),
      .entry_ok       (entry_ok),
      .power_wait     (power_wait),
      .mode_wait      (mode_wait),
      .entry_wait     (entry_wait)
  );

  // whole-PC and whole-channel readiness
  logic [NUM_PC-1:0][NUM_SLOTS-1:0] pc_closed_ok;
  logic [NUM_PC-1:0][NUM_SLOTS-1:0] pc_refreshed_ok;
  logic [NUM_PC-1:0][NUM_SLOTS-1:0] pc_pre_ok;
  logic                             active;

  assign active = power == PWR_ACTIVE;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int p = 0; p < NUM_PC; p++) begin
        pc_closed_ok[p][s]    = 1'b1;
        pc_refreshed_ok[p][s] = 1'b1;
        pc_pre_ok[p][s]       = 1'b1;
        for (int b = 0; b < NB; b++) begin
          pc_closed_ok[p][s] = pc_closed_ok[p][s] && !bank_open[p][b] && bank_rp_ok[p][b][s];
          pc_refreshed_ok[p][s] = pc_refreshed_ok[p][s] && bank_rfcsb_ok[p][b][s];
          pc_pre_ok[p][s] = pc_pre_ok[p][s] && bank_pre_ok[p][b][s];
        end
      end
    end
  end

  // row candidates
  always_comb begin
    for (int i = 0; i < NUM_ROW_CAND; i++) begin
      logic                  pc;
      logic [BANK_WIDTH-1:0] b;
      logic                  in_range;
      pc       = row_cand[i].pc;
      b        = row_cand[i].bank[BANK_WIDTH-1:0];
      in_range = 32'(row_cand[i].bank) < NB;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        logic channel_free;
        logic pc_free;
        logic bank_idle;
        logic legal;
        channel_free = chan_ok[s] && ((s != 0) || !row_busy);
        pc_free = active && channel_free && pc_ref_ok[pc][s];
        bank_idle    = in_range && !bank_open[pc][b] && bank_rp_ok[pc][b][s] && bank_rfcsb_ok[pc][b][s];
        case (row_cand[i].cmd)
          ROW_ACT:
          legal = pc_free && bank_idle && bank_rc_ok[pc][b][s] && bank_act_spacing_ok[pc][b][s]
                && pc_faw_ok[pc][s];
          ROW_PRE: legal = pc_free && in_range && bank_pre_ok[pc][b][s];
          ROW_PREA: legal = pc_free && pc_pre_ok[pc][s];
          ROW_REFSB: legal = pc_free && bank_idle && bank_refsb_spacing_ok[pc][b][s];
          ROW_REF: legal = pc_free && pc_closed_ok[pc][s] && pc_refreshed_ok[pc][s];
          ROW_PDE: legal = active && channel_free && entry_ok[s];
          ROW_SRE:
          legal = active && channel_free && entry_ok[s] && pc_ref_ok[0][s] && pc_ref_ok[1][s]
                && pc_closed_ok[0][s] && pc_closed_ok[1][s] && pc_refreshed_ok[0][s]
                && pc_refreshed_ok[1][s];
          ROW_PDX: legal = (power == PWR_POWER_DOWN) && channel_free;
          ROW_SRX: legal = (power == PWR_SELF_REF) && channel_free;
          default: legal = 1'b0;
        endcase
        row_ok[i][s] = row_cand[i].valid && legal;
      end
    end
  end

  // column candidates
  // The candidate row is compared with the open row of every bank before the bank is selected, which
  // keeps the bank select off the row bits.
  always_comb begin
    for (int j = 0; j < NUM_COL_CAND; j++) begin
      logic                                         pc;
      logic [BANK_WIDTH-1:0]                        b;
      logic                                         in_range;
      logic [    NUM_PC-1:0][NB-1:0][NUM_SLOTS-1:0] bank_ready;
      pc = col_cand[j].pc;
      b = col_cand[j].bank[BANK_WIDTH-1:0];
      in_range = 32'(col_cand[j].bank) < NB;
      for (int p = 0; p < NUM_PC; p++) begin
        for (int k = 0; k < NB; k++) begin
          for (int s = 0; s < NUM_SLOTS; s++) begin
            bank_ready[p][k][s] = bank_open[p][k] && (bank_row[p][k] == col_cand[j].row[RW-1:0])
                && bank_rcd_ok[p][k][s];
          end
        end
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        logic access_free;
        logic legal;
        access_free = active && chan_ok[s] && pc_ref_ok[pc][s] && in_range && bank_ready[pc][b][s];
        case (col_cand[j].cmd)
          COL_RD, COL_RDA: legal = access_free && pc_read_ok[pc][s];
          COL_WR, COL_WRA: legal = access_free && pc_write_ok[pc][s];
          COL_MRS: legal = active && chan_ok[s] && pc_closed_ok[0][s] && pc_closed_ok[1][s];
          default: legal = 1'b0;
        endcase
        col_ok[j][s] = col_cand[j].valid && legal;
      end
    end
  end

  // slot pairs
  thb_timing_pairs u_pairs (
      .row_cand  (row_cand),
      .col_cand  (col_cand),
      .pair_cross(pair_cross),
      .pair_same (pair_same)
  );

  // ACT outlook for the schedulers
  always_comb begin
    for (int p = 0; p < NUM_PC; p++) begin
      for (int b = 0; b < NB; b++) begin
        act_soon[p][b] = active && power_ok[NUM_SLOTS] && pc_ref_ok[p][NUM_SLOTS] && !bank_open[p][b]
                       && bank_rc_ok[p][b][NUM_SLOTS] && bank_rp_ok[p][b][NUM_SLOTS]
                       && bank_rfcsb_ok[p][b][NUM_SLOTS];
      end
    end
  end

`ifndef SYNTHESIS
  // assertions sample rst_n on the clock, the flops use it asynchronously
  // verilator lint_off SYNCASYNCNET
  a_row_bus :
  assert property (@(posedge clk) disable iff (!rst_n) row_busy |-> issue_row[0].cmd == ROW_NOP);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
