module thb_timing_formal
  import thb_pkg::*;
#(
    parameter int unsigned NUM_OFFERS = 2
) (
    input logic                               clk,
    input thb_timing_t                        timing,
    input logic         [NUM_OFFERS-1:0]      row_valid,
    input thb_row_cmd_e [NUM_OFFERS-1:0]      row_cmd,
    input logic         [NUM_OFFERS-1:0]      row_pc,
    input logic         [NUM_OFFERS-1:0][2:0] row_bank,
    input logic         [NUM_OFFERS-1:0]      row_row,
    input logic         [NUM_OFFERS-1:0]      col_valid,
    input thb_col_cmd_e [NUM_OFFERS-1:0]      col_cmd,
    input logic         [NUM_OFFERS-1:0]      col_pc,
    input logic         [NUM_OFFERS-1:0][2:0] col_bank,
    input logic         [NUM_OFFERS-1:0]      col_row,
    input logic         [ NUM_SLOTS-1:0]      row_take,
    input logic         [ NUM_SLOTS-1:0]      col_take,
    input logic         [ NUM_SLOTS-1:0]      row_pick,
    input logic         [ NUM_SLOTS-1:0]      col_pick
);

  localparam thb_cfg_t CFG = '{NUM_BANKS: 4, QUEUE_DEPTH: 8, ROW_WIDTH: 14, AXI_ID_WIDTH: 8};
  localparam int unsigned NB = CFG.NUM_BANKS;
  localparam int unsigned RW = CFG.ROW_WIDTH;
  localparam int unsigned RESET_CYCLES = 1;

  // timing registers at formal size, in slots
  localparam int unsigned SHORT_MAX = 4;
  localparam int unsigned LONG_MAX = 8;

  // reset for the first cycle
  // The engine takes the reset asynchronously and the monitor synchronously.
  // verilator lint_off SYNCASYNCNET
  logic [1:0] reset_count;
  logic       rst_n;
  // verilator lint_on SYNCASYNCNET

  initial reset_count = '0;

  always @(posedge clk) begin
    if (reset_count != 2'(RESET_CYCLES)) begin
      reset_count <= reset_count + 1'b1;
    end
  end

  assign rst_n = reset_count == 2'(RESET_CYCLES);

  // timing registers, held for the whole run
  thb_timing_t timing_prev;
  logic        timing_held;
  thb_rcfg_t   rcfg;

  initial timing_held = 1'b0;

  always @(posedge clk) begin
    timing_prev <= timing;
    timing_held <= 1'b1;
  end

  always_comb begin
    if (timing_held) begin
      assume (timing == timing_prev);
    end
  end

  always_comb begin
    rcfg        = '0;
    rcfg.timing = timing;
  end

  function automatic logic short_range(input logic [TIMING_WIDTH-1:0] value);
    return (value >= 2) && (value <= SHORT_MAX);
  endfunction

  function automatic logic long_range(input logic [LONG_TIMING_WIDTH-1:0] value);
    return (value >= 2) && (value <= LONG_MAX);
  endfunction

  always_comb begin
    assume (short_range(timing.rl));
    assume (short_range(timing.wl));
    assume (short_range(timing.trcd));
    assume (short_range(timing.trp));
    assume (short_range(timing.tras));
    assume (short_range(timing.trc));
    assume (short_range(timing.trrd));
    assume (long_range(LONG_TIMING_WIDTH'(timing.tfaw)));
    assume (short_range(timing.tccd));
    assume (short_range(timing.twtr));
    assume (short_range(timing.trtw));
    assume (short_range(timing.twr));
    assume (short_range(timing.trtp));
    assume (short_range(timing.trrefd));
    assume (short_range(timing.txp));
    assume (short_range(timing.tcke));
    assume (short_range(timing.tmrd));
    assume (long_range(timing.trfc));
    assume (long_range(timing.trfcsb));
    assume (long_range(timing.txs));
  end

  // candidates
  // The engine builds the same logic for every candidate index, so two row and two column
  // candidates of different sources are offered and the rest stay empty. Bank numbers reach 7 to
  // cover out-of-range banks, and two rows per bank are enough to tell a hit from a miss.
  localparam int unsigned ROW_SOURCE[NUM_OFFERS] = '{RC_ACT0, RC_MAINT};
  localparam int unsigned COL_SOURCE[NUM_OFFERS] = '{CC_PC0, CC_INIT};

  thb_row_cand_t [NUM_ROW_CAND-1:0] row_cand;
  thb_col_cand_t [NUM_COL_CAND-1:0] col_cand;

  always_comb begin
    row_cand = '0;
    col_cand = '0;
    for (int k = 0; k < NUM_OFFERS; k++) begin
      row_cand[ROW_SOURCE[k]].valid = row_valid[k];
      row_cand[ROW_SOURCE[k]].cmd   = row_cmd[k];
      row_cand[ROW_SOURCE[k]].pc    = row_pc[k];
      row_cand[ROW_SOURCE[k]].bank  = MAX_BANK_WIDTH'(row_bank[k]);
      row_cand[ROW_SOURCE[k]].row   = MAX_ROW_WIDTH'(row_row[k]);
      col_cand[COL_SOURCE[k]].valid = col_valid[k];
      col_cand[COL_SOURCE[k]].cmd   = col_cmd[k];
      col_cand[COL_SOURCE[k]].pc    = col_pc[k];
      col_cand[COL_SOURCE[k]].bank  = MAX_BANK_WIDTH'(col_bank[k]);
      col_cand[COL_SOURCE[k]].row   = MAX_ROW_WIDTH'(col_row[k]);
    end
  end

  logic          [NUM_ROW_CAND-1:0][    NUM_SLOTS-1:0]         row_ok;
  logic          [NUM_COL_CAND-1:0][    NUM_SLOTS-1:0]         col_ok;
  logic          [    NUM_CAND-1:0][     NUM_CAND-1:0]         pair_cross;
  logic          [NUM_ROW_CAND-1:0][ NUM_COL_CAND-1:0]         pair_same;
  thb_row_slot_t [   NUM_SLOTS-1:0]                            issue_row;
  thb_col_slot_t [   NUM_SLOTS-1:0]                            issue_col;
  logic          [   NUM_SLOTS-1:0][MAX_ROW_WIDTH-1:0]         issue_col_row;
  logic          [      NUM_PC-1:0][           NB-1:0]         bank_open;
  logic          [      NUM_PC-1:0][           NB-1:0][RW-1:0] bank_row;
  // the ACT outlook is for the schedulers and has no rule of its own
  // verilator lint_off UNUSEDSIGNAL
  logic          [      NUM_PC-1:0][           NB-1:0]         act_soon;
  // verilator lint_on UNUSEDSIGNAL

  thb_timing #(
      .CFG(CFG)
  ) u_timing (
      .clk       (clk),
      .rst_n     (rst_n),
      .rcfg      (rcfg),
      .row_cand  (row_cand),
      .col_cand  (col_cand),
      .row_ok    (row_ok),
      .col_ok    (col_ok),
      .pair_cross(pair_cross),
      .pair_same (pair_same),
      .issue_row (issue_row),
      .issue_col (issue_col),
      .bank_open (bank_open),
      .bank_row  (bank_row),
      .act_soon  (act_soon)
  );

  // packer
  // A pick is placed only when the engine allows it alone in its slot and the pair tables allow it
  // next to the picks already placed. The same candidate is never placed twice in one cycle.
  logic          [NUM_SLOTS-1:0] row_placed;
  logic          [NUM_SLOTS-1:0] col_placed;
  thb_row_cand_t [NUM_SLOTS-1:0] row_chosen;
  thb_col_cand_t [NUM_SLOTS-1:0] col_chosen;

  always_comb begin
    logic [NUM_SLOTS-1:0][NUM_ROW_CAND-1:0] row_hot;
    logic [NUM_SLOTS-1:0][NUM_COL_CAND-1:0] col_hot;
    logic [ NUM_CAND-1:0]                   first_placed;
    logic [NUM_SLOTS-1:0]                   row_legal;
    logic [NUM_SLOTS-1:0]                   col_legal;
    logic                                   same_row;
    logic                                   same_col;
    logic                                   row_crossed;
    logic                                   col_crossed;
    logic [NUM_SLOTS-1:0]                   row_col_same;

    // one-hot picks, out-of-range picks place nothing
    for (int s = 0; s < NUM_SLOTS; s++) begin
      row_legal[s]  = 1'b0;
      col_legal[s]  = 1'b0;
      row_chosen[s] = '0;
      col_chosen[s] = '0;
      for (int i = 0; i < NUM_ROW_CAND; i++) begin
        row_hot[s][i] = row_take[s] && (i == ROW_SOURCE[row_pick[s]]);
        if (row_hot[s][i]) begin
          row_legal[s]  = row_ok[i][s];
          row_chosen[s] = row_cand[i];
        end
      end
      for (int j = 0; j < NUM_COL_CAND; j++) begin
        col_hot[s][j] = col_take[s] && (j == COL_SOURCE[col_pick[s]]);
        if (col_hot[s][j]) begin
          col_legal[s]  = col_ok[j][s];
          col_chosen[s] = col_cand[j];
        end
      end
    end

    // row and column command sharing a slot
    for (int s = 0; s < NUM_SLOTS; s++) begin
      row_col_same[s] = 1'b0;
      for (int i = 0; i < NUM_ROW_CAND; i++) begin
        for (int j = 0; j < NUM_COL_CAND; j++) begin
          row_col_same[s] = row_col_same[s] || (row_hot[s][i] && col_hot[s][j] && pair_same[i][j]);
        end
      end
    end

    row_placed[0] = rst_n && row_legal[0];
    col_placed[0] = rst_n && col_legal[0] && !(row_placed[0] && row_col_same[0]);

    // slot 0 against slot 1
    first_placed[NUM_ROW_CAND-1:0] = row_placed[0] ? row_hot[0] : '0;
    first_placed[NUM_CAND-1:NUM_ROW_CAND] = col_placed[0] ? col_hot[0] : '0;
    same_row = (first_placed[NUM_ROW_CAND-1:0] & row_hot[1]) != '0;
    same_col = (first_placed[NUM_CAND-1:NUM_ROW_CAND] & col_hot[1]) != '0;
    row_crossed = 1'b0;
    col_crossed = 1'b0;
    for (int a = 0; a < NUM_CAND; a++) begin
      for (int i = 0; i < NUM_ROW_CAND; i++) begin
        row_crossed = row_crossed || (first_placed[a] && row_hot[1][i] && pair_cross[a][i]);
      end
      for (int j = 0; j < NUM_COL_CAND; j++) begin
        col_crossed = col_crossed
                    || (first_placed[a] && col_hot[1][j] && pair_cross[a][NUM_ROW_CAND+j]);
      end
    end

    row_placed[1] = rst_n && row_legal[1] && !same_row && !row_crossed;
    col_placed[1] = rst_n && col_legal[1] && !same_col && !col_crossed
                  && !(row_placed[1] && row_col_same[1]);

    for (int s = 0; s < NUM_SLOTS; s++) begin
      issue_row[s]     = '0;
      issue_col[s]     = '0;
      issue_col_row[s] = '0;
      issue_row[s].cmd = ROW_NOP;
      issue_col[s].cmd = COL_NOP;
      if (row_placed[s]) begin
        issue_row[s].cmd  = row_chosen[s].cmd;
        issue_row[s].pc   = row_chosen[s].pc;
        issue_row[s].bank = row_chosen[s].bank;
        issue_row[s].row  = row_chosen[s].row;
      end
      if (col_placed[s]) begin
        issue_col[s].cmd   = col_chosen[s].cmd;
        issue_col[s].pc    = col_chosen[s].pc;
        issue_col[s].bank  = col_chosen[s].bank;
        issue_col[s].col   = col_chosen[s].col;
        issue_col[s].mr_op = col_chosen[s].mr_op;
        issue_col_row[s]   = col_chosen[s].row;
      end
    end
  end

  // timing table, and the invariants that tie the engine's waits to its ages
  thb_timing_invariants #(
      .CFG      (CFG),
      .CW       (LONG_TIMING_WIDTH + 1),
      .AGE_WIDTH(6),
      .AGE_NEVER(16),
      .ROW_GIVEN(1'b1)
  ) u_invariants (
      .clk(clk),
      .rst_n(rst_n),
      .timing(timing),
      .issue_row(issue_row),
      .issue_col(issue_col),
      .issue_col_row(issue_col_row),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .power(u_timing.power),
      .bank_rc_wait(u_timing.bank_rc_wait),
      .bank_rp_wait(u_timing.bank_rp_wait),
      .bank_rfcsb_wait(u_timing.bank_rfcsb_wait),
      .bank_ras_wait(u_timing.bank_ras_wait),
      .bank_column_pre_wait(u_timing.bank_column_pre_wait),
      .bank_rcd_wait(u_timing.bank_rcd_wait),
      .bank_act_spacing_wait(u_timing.bank_act_spacing_wait),
      .bank_refsb_spacing_wait(u_timing.bank_refsb_spacing_wait),
      .bank_rc_ok(u_timing.bank_rc_ok),
      .bank_rp_ok(u_timing.bank_rp_ok),
      .bank_rfcsb_ok(u_timing.bank_rfcsb_ok),
      .bank_pre_ok(u_timing.bank_pre_ok),
      .bank_rcd_ok(u_timing.bank_rcd_ok),
      .bank_act_spacing_ok(u_timing.bank_act_spacing_ok),
      .bank_refsb_spacing_ok(u_timing.bank_refsb_spacing_ok),
      .faw_window({u_timing.g_pc[1].u_pc.u_faw.window, u_timing.g_pc[0].u_pc.u_faw.window}),
      .faw_oldest({u_timing.g_pc[1].u_pc.u_faw.oldest, u_timing.g_pc[0].u_pc.u_faw.oldest}),
      .pc_faw_wait(u_timing.pc_faw_wait),
      .pc_read_wait(u_timing.pc_read_wait),
      .pc_write_wait(u_timing.pc_write_wait),
      .pc_ref_wait(u_timing.pc_ref_wait),
      .pc_faw_ok(u_timing.pc_faw_ok),
      .pc_read_ok(u_timing.pc_read_ok),
      .pc_write_ok(u_timing.pc_write_ok),
      .pc_ref_ok(u_timing.pc_ref_ok),
      .power_wait(u_timing.power_wait),
      .mode_wait(u_timing.mode_wait),
      .entry_wait(u_timing.entry_wait),
      .power_ok(u_timing.power_ok),
      .chan_ok(u_timing.chan_ok),
      .entry_ok(u_timing.entry_ok),
      .row_busy(u_timing.row_busy),
      .delay_timing(u_timing.u_delays.timing),
      .delay_sums({
        u_timing.u_delays.write_recovery,
        u_timing.u_delays.write_to_read,
        u_timing.u_delays.read_to_write,
        u_timing.u_delays.read_done
      }),
      .delay_waits({
        u_timing.after_rp,
        u_timing.until_rp,
        u_timing.after_rc,
        u_timing.until_rc,
        u_timing.after_rfcsb,
        u_timing.until_rfcsb,
        u_timing.after_ras,
        u_timing.until_ras,
        u_timing.after_rtp,
        u_timing.until_rtp,
        u_timing.after_write,
        u_timing.until_write,
        u_timing.after_rcd,
        u_timing.until_rcd,
        u_timing.after_rrd,
        u_timing.until_rrd,
        u_timing.after_rrefd,
        u_timing.until_rrefd,
        u_timing.after_faw,
        u_timing.after_ccd,
        u_timing.until_ccd,
        u_timing.after_write_read,
        u_timing.until_write_read,
        u_timing.after_read_write,
        u_timing.until_read_write,
        u_timing.after_rfc,
        u_timing.until_rfc,
        u_timing.after_mrd,
        u_timing.until_mrd,
        u_timing.after_xp,
        u_timing.until_xp,
        u_timing.after_xs,
        u_timing.until_xs,
        u_timing.after_cke,
        u_timing.until_cke,
        u_timing.after_read_done,
        u_timing.until_read_done,
        u_timing.after_rtp_rp,
        u_timing.until_rtp_rp,
        u_timing.after_write_rp,
        u_timing.until_write_rp
      }),
      .delay_trp({u_timing.trp, u_timing.trp_minus_two})
  );

  // the registers are held from the first cycle out of reset
  always_comb begin
    if (rst_n) begin
      check_held : assert (timing_held);
    end
  end

endmodule
