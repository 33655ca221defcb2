module thb_sched_queue
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT,
    parameter bit WRITE = 1'b0,
    parameter int unsigned SLOT_WIDTH = ROB_IDX_WIDTH,
    localparam int unsigned NB = CFG.NUM_BANKS,
    localparam int unsigned QD = CFG.QUEUE_DEPTH,
    localparam int unsigned RW = CFG.ROW_WIDTH,
    localparam int unsigned BW = $clog2(NB),
    localparam int unsigned QW = $clog2(QD)
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic [      AGE_WIDTH-1:0]                     age_cap,
    input  logic                                           mode_write,
    input  logic                                           ins_valid,
    input  logic [             BW-1:0]                     ins_bank,
    input  logic [             RW-1:0]                     ins_row,
    input  logic [ LINE_COL_WIDTH-1:0]                     ins_col,
    input  logic [ ATOMS_PER_LINE-1:0]                     ins_atoms,
    input  logic [ ATOMS_PER_LINE-1:0]                     ins_full,
    input  logic [     SLOT_WIDTH-1:0]                     ins_slot,
    input  logic                                           ins_tail,
    input  logic                                           ins_pred_valid,
    input  logic                                           ins_pred_write,
    input  logic [             QW-1:0]                     ins_pred_index,
    input  logic                                           ins_row_hit,
    output logic [             QW-1:0]                     alloc_index,
    input  logic [                1:0][            BW-1:0] cam_bank,
    input  logic [                1:0][            RW-1:0] cam_row,
    input  logic [                1:0][LINE_COL_WIDTH-1:0] cam_col,
    output logic [                1:0][            QD-1:0] cam_match,
    output logic [ ATOMS_PER_LINE-1:0]                     cam_full,
    output logic [     SLOT_WIDTH-1:0]                     cam_slot,
    input  logic [             QD-1:0]                     clear_tail,
    input  logic                                           done_valid,
    input  logic                                           done_write,
    input  logic [             QW-1:0]                     done_index,
    input  logic                                           issue_valid,
    input  logic [             QW-1:0]                     issue_index,
    input  logic                                           issue_rmw,
    input  logic                                           issue_atom,
    input  logic                                           act_valid,
    input  logic [             BW-1:0]                     act_bank,
    input  logic [             RW-1:0]                     act_row,
    input  logic                                           stage_valid,
    input  logic [             QW-1:0]                     stage_index,
    input  logic [STAGE_IDX_WIDTH-1:0]                     stage_number,
    input  logic [ ATOMS_PER_LINE-1:0]                     stage_merge,
    input  logic [             NB-1:0]                     bank_open,
    input  logic [             NB-1:0]                     act_soon,
    input  logic [             NB-1:0]                     ref_block,
    input  logic [  STAGES_PER_PC-1:0]                     stg_ready,
    input  logic [             NB-1:0]                     keep_bank,
    input  logic [             NB-1:0]                     two_hit_bank,
    input  logic [             NB-1:0]                     aged_bank,
    input  logic [             QD-1:0]                     cross_later,
    output logic [             NB-1:0]                     hit_part,
    output logic [             NB-1:0]                     two_hit_part,
    output logic [             NB-1:0]                     keep_part,
    output logic [             NB-1:0]                     aged_part,
    output logic [             NB-1:0]                     pre_need_part,
    output logic [             NB-1:0]                     queued_part,
    input  logic                                           col_excl_valid,
    input  logic [             QW-1:0]                     col_excl_index,
    input  logic                                           last_valid,
    input  logic [             QW-1:0]                     last_index,
    input  logic [             NB-1:0]                     col_bank_block,
    input  logic [             NB-1:0]                     act_bank_block,
    input  logic [             NB-1:0]                     pre_bank_block,
    input  logic [             QD-1:0]                     col_outside,
    input  logic [             QD-1:0]                     act_outside,
    input  logic [             QD-1:0]                     pre_outside,
    output logic [             QD-1:0]                     live,
    output logic [             QD-1:0][            BW-1:0] entry_bank,
    output logic [             QD-1:0]                     blocked,
    output logic [             QD-1:0]                     col_request,
    output logic [             QD-1:0]                     act_request,
    output logic [             QD-1:0]                     pre_request,
    output logic                                           col_any,
    output logic [             QW-1:0]                     col_index,
    output logic [             BW-1:0]                     col_bank,
    output logic [             RW-1:0]                     col_row,
    output logic [ LINE_COL_WIDTH-1:0]                     col_col,
    output logic [ ATOMS_PER_LINE-1:0]                     col_left,
    output logic [ ATOMS_PER_LINE-1:0]                     col_rmw,
    output logic [     SLOT_WIDTH-1:0]                     col_slot,
    output logic [STAGE_IDX_WIDTH-1:0]                     col_stage,
    output logic                                           col_precharge_ok,
    output logic                                           col_yields,
    output logic                                           act_any,
    output logic                                           act_yields,
    output logic [             BW-1:0]                     act_pick_bank,
    output logic [             RW-1:0]                     act_pick_row,
    output logic                                           pre_any,
    output logic                                           pre_yields,
    output logic [             BW-1:0]                     pre_pick_bank,
    output logic                                           stg_any,
    output logic [             QW-1:0]                     stg_index,
    output logic [             BW-1:0]                     stg_bank,
    output logic [             RW-1:0]                     stg_row,
    output logic [ LINE_COL_WIDTH-1:0]                     stg_col,
    output logic [ ATOMS_PER_LINE-1:0]                     stg_atoms,
    output logic [ ATOMS_PER_LINE-1:0]                     stg_full,
    output logic [     SLOT_WIDTH-1:0]                     stg_slot,
    input  logic [             QD-1:0]                     aged_outside,
    output logic [             QD-1:0]                     aged_request,
    output logic                                           aged_any,
    output logic                                           aged_win,
    output logic [             QW-1:0]                     aged_index,
    output logic                                           chain_free_any,
    output logic                                           empty
);

  localparam logic [AGE_WIDTH-1:0] AGE_MAX = '1;

  // entry state
  logic [QD-1:0]                      valid_q;
  logic [QD-1:0]                      tail_q;
  logic [QD-1:0]                      wait_q;
  logic [QD-1:0]                      row_hit_q;
  logic [QD-1:0]                      staged_q;
  logic [QD-1:0][STAGE_IDX_WIDTH-1:0] stage_q;
  logic [QD-1:0][             BW-1:0] bank_q;
  logic [QD-1:0][             RW-1:0] row_q;
  logic [QD-1:0][ LINE_COL_WIDTH-1:0] col_q;
  logic [QD-1:0][ ATOMS_PER_LINE-1:0] atoms_q;
  logic [QD-1:0][ ATOMS_PER_LINE-1:0] full_q;
  logic [QD-1:0][ ATOMS_PER_LINE-1:0] left_q;
  logic [QD-1:0][ ATOMS_PER_LINE-1:0] rmw_q;
  logic [QD-1:0][     SLOT_WIDTH-1:0] slot_q;
  logic [QD-1:0]                      pred_write_q;
  logic [QD-1:0][             QW-1:0] pred_index_q;
  logic [QD-1:0][      AGE_WIDTH-1:0] age_q;
  logic [QD-1:0]                      aged_q;
  logic [QD-1:0]                      not_first_q;
  logic [QD-1:0]                      blocked_q;
  logic [QD-1:0][             QD-1:0] order_q;
  logic [QD-1:0][             QD-1:0] older;
  logic [QD-1:0][             QD-1:0] ahead;

  // registered ready vectors
  logic [QD-1:0]                      col_ready_q;
  logic [QD-1:0]                      act_ready_q;
  logic [QD-1:0]                      pre_ready_q;
  logic [QD-1:0]                      stg_ready_q;
  logic [QD-1:0]                      stg_held_q;
  logic                               stg_free_any_q;
  logic [QD-1:0]                      aged_ready_q;
  logic [QD-1:0]                      precharge_ok_q;

  // per-entry views of the bank state
  logic [QD-1:0]                      entry_open;
  logic [QD-1:0]                      entry_soon;
  logic [QD-1:0]                      entry_block;
  logic [QD-1:0]                      entry_hit;
  logic [QD-1:0]                      entry_aged;
  logic [QD-1:0]                      entry_eligible;
  logic [QD-1:0]                      entry_early_act;
  logic [NB-1:0][             QD-1:0] in_bank;
  logic [NB-1:0]                      staged_bank;
  logic [QD-1:0]                      entry_blocked;
  logic [QD-1:0]                      entry_completing;
  logic [QD-1:0]                      entry_issued;
  logic [QD-1:0]                      older_in_bank;
  logic [QD-1:0]                      insert_onehot;

  // The issue and done inputs report the previous cycle's column command. An entry that has
  // finished stays valid for that cycle, so only its slot is held and every other use skips it.
  always_comb begin
    for (int e = 0; e < QD; e++) begin
      entry_completing[e] = done_valid & (done_write == WRITE) & (done_index == QW'(e));
      entry_issued[e] = issue_valid & (issue_index == QW'(e));
      live[e] = valid_q[e] & ~entry_completing[e];
      entry_open[e] = bank_open[bank_q[e]];
      entry_soon[e] = act_soon[bank_q[e]];
      entry_block[e] = ref_block[bank_q[e]];
      entry_hit[e] = live[e] & row_hit_q[e] & entry_open[e];
      entry_aged[e] = live[e] & aged_q[e];
    end
  end

  // age matrix, only the upper triangle is stored
  always_comb begin
    for (int i = 0; i < QD; i++) begin
      for (int j = 0; j < QD; j++) begin
        if (i < j) older[i][j] = order_q[i][j];
        else if (i > j) older[i][j] = ~order_q[j][i];
        else older[i][j] = 1'b0;
        ahead[j][i] = older[i][j];
      end
    end
  end

  // free slot
  always_comb begin
    alloc_index = '0;
    for (int e = QD - 1; e >= 0; e--) begin
      if (!valid_q[e]) alloc_index = QW'(e);
    end
    insert_onehot = '0;
    if (ins_valid) insert_onehot[alloc_index] = 1'b1;
  end

  // line compare
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int e = 0; e < QD; e++) begin
        cam_match[p][e] = live[e] & tail_q[e]
            & (bank_q[e] == cam_bank[p]) & (row_q[e] == cam_row[p]) & (col_q[e] == cam_col[p]);
      end
    end
    cam_full = '0;
    cam_slot = '0;
    for (int e = 0; e < QD; e++) begin
      cam_full = cam_full | (full_q[e] & {ATOMS_PER_LINE{cam_match[0][e]}});
      cam_slot = cam_slot | (slot_q[e] & {SLOT_WIDTH{cam_match[0][e]}});
    end
  end

  // entry update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      tail_q <= '0;
      wait_q <= '0;
      row_hit_q <= '0;
      staged_q <= '0;
      stage_q <= '0;
      bank_q <= '0;
      row_q <= '0;
      col_q <= '0;
      atoms_q <= '0;
      full_q <= '0;
      left_q <= '0;
      rmw_q <= '0;
      slot_q <= '0;
      pred_write_q <= '0;
      pred_index_q <= '0;
      age_q <= '0;
      aged_q <= '0;
      order_q <= '0;
    end else begin
      for (int e = 0; e < QD; e++) begin
        if (valid_q[e] && age_q[e] != AGE_MAX) age_q[e] <= age_q[e] + 1'b1;
        aged_q[e] <= valid_q[e] & (age_q[e] >= age_cap);

        if (act_valid && bank_q[e] == act_bank) row_hit_q[e] <= (row_q[e] == act_row);

        if (clear_tail[e]) tail_q[e] <= 1'b0;

        if (wait_q[e] && done_valid && pred_write_q[e] == done_write
            && pred_index_q[e] == done_index) begin
          wait_q[e] <= 1'b0;
        end

        if (entry_issued[e]) begin
          if (issue_rmw) rmw_q[e][issue_atom] <= 1'b0;
          else left_q[e][issue_atom] <= 1'b0;
        end

        if (WRITE && stage_valid && stage_index == QW'(e)) begin
          staged_q[e] <= 1'b1;
          stage_q[e] <= stage_number;
          rmw_q[e] <= stage_merge;
        end

        if (entry_completing[e]) begin
          valid_q[e]  <= 1'b0;
          tail_q[e]   <= 1'b0;
          staged_q[e] <= 1'b0;
        end

        if (insert_onehot[e]) begin
          valid_q[e] <= 1'b1;
          tail_q[e] <= ins_tail;
          wait_q[e] <= ins_pred_valid;
          pred_write_q[e] <= ins_pred_write;
          pred_index_q[e] <= ins_pred_index;
          row_hit_q[e] <= ins_row_hit;
          staged_q[e] <= 1'b0;
          stage_q[e] <= '0;
          bank_q[e] <= ins_bank;
          row_q[e] <= ins_row;
          col_q[e] <= ins_col;
          atoms_q[e] <= ins_atoms;
          full_q[e] <= ins_full;
          left_q[e] <= ins_atoms;
          rmw_q[e] <= '0;
          slot_q[e] <= ins_slot;
          age_q[e] <= '0;
          aged_q[e] <= 1'b0;
        end

        // the new entry is younger than every other
        for (int j = e + 1; j < QD; j++) begin
          if (insert_onehot[e]) order_q[e][j] <= 1'b0;
          if (insert_onehot[j]) order_q[e][j] <= 1'b1;
        end
      end
    end
  end

  // A refreshed bank takes no ACT until tRFCSB (tRFC) after its refresh. Until act_soon returns,
  // its writes are loaded only when no other write waits, or they could take every staging
  // register while other banks are written. An aged write is not held.
  logic [NB-1:0] refresh_hold;

  if (WRITE) begin : g_refresh_hold
    logic [NB-1:0] refresh_hold_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) refresh_hold_q <= '0;
      else refresh_hold_q <= ref_block | (refresh_hold_q & ~act_soon & ~bank_open);
    end

    assign refresh_hold = refresh_hold_q;
  end else begin : g_no_refresh_hold
    assign refresh_hold = '0;
  end

  // ready stage
  logic [QD-1:0] col_ready_d;
  logic [QD-1:0] act_ready_d;
  logic [QD-1:0] pre_ready_d;
  logic [QD-1:0] stg_ready_d;
  logic [QD-1:0] stg_held_d;
  logic [QD-1:0] aged_ready_d;
  logic [QD-1:0] precharge_ok_d;

  // Requests age at one rate, so a bank with an aged request has an aged oldest request, and
  // that request blocks every other one in the bank. The order is one cycle old, and a new entry
  // counts as blocked until it has been compared.
  logic [QD-1:0][QD-1:0] same_bank;

  always_comb begin
    for (int i = 0; i < QD; i++) begin
      same_bank[i][i] = 1'b0;
      for (int j = i + 1; j < QD; j++) begin
        same_bank[i][j] = (bank_q[i] == bank_q[j]);
        same_bank[j][i] = same_bank[i][j];
      end
    end
  end

  always_comb begin
    for (int e = 0; e < QD; e++) begin
      older_in_bank[e] = cross_later[e] | |(live & ahead[e] & same_bank[e]);
      entry_blocked[e] = aged_bank[bank_q[e]] & not_first_q[e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      not_first_q <= '0;
      blocked_q   <= '0;
    end else begin
      not_first_q <= older_in_bank | insert_onehot;
      if (WRITE) blocked_q <= entry_blocked & live & ~staged_q;
      else blocked_q <= entry_blocked & live;
    end
  end

  // A winner that is not first in its bank carries that mark into the candidate register, which
  // gives the command up when the bank comes to hold an aged request. The mark can only clear
  // later, so a stale one costs a reload and never lets a blocked command through.
  logic [QD-1:0] yields;

  if (WRITE) begin : g_write_yields
    assign yields = not_first_q & ~staged_q;
  end else begin : g_read_yields
    assign yields = not_first_q;
  end

  assign blocked = blocked_q;
  assign entry_bank = bank_q;

  always_comb begin
    for (int e = 0; e < QD; e++) begin
      // a write without a stage never keeps or closes a row, and opens one only in a bank that no
      // stage holder waits for, or it could starve the stage holders
      if (WRITE) begin
        entry_eligible[e] = live[e] & staged_q[e] & (mode_write | (|rmw_q[e]));
        entry_early_act[e] = live[e] & ~staged_q[e] & ~wait_q[e] & mode_write
            & ~staged_bank[bank_q[e]] & ~entry_blocked[e];
      end else begin
        entry_eligible[e]  = live[e] & ~wait_q[e] & ~mode_write & ~entry_blocked[e];
        entry_early_act[e] = 1'b0;
      end
    end
  end

  // An entry with an issue still to apply shows its old atoms here (a write that has just sent
  // its last RMW read would look ready for its WR), so it is held back one more cycle.
  always_comb begin
    for (int e = 0; e < QD; e++) begin
      if (WRITE) begin
        col_ready_d[e] = live[e] & staged_q[e] & entry_hit[e] & ~entry_block[e] & ~entry_issued[e]
            & ((|rmw_q[e]) | stg_ready[stage_q[e]]);
      end else begin
        col_ready_d[e] = entry_eligible[e] & entry_hit[e] & ~entry_block[e] & ~entry_issued[e];
      end
      act_ready_d[e] = (entry_eligible[e] | entry_early_act[e]) & ~entry_open[e] & entry_soon[e]
          & ~entry_block[e];
      pre_ready_d[e] = entry_eligible[e] & entry_open[e] & ~row_hit_q[e]
          & ~keep_bank[bank_q[e]] & ~entry_block[e];
      stg_ready_d[e] = WRITE & live[e] & ~staged_q[e] & ~wait_q[e] & ~entry_blocked[e]
          & ~entry_block[e];
      stg_held_d[e] = refresh_hold[bank_q[e]] & ~aged_q[e];
      aged_ready_d[e] = entry_aged[e] & ~wait_q[e];
      precharge_ok_d[e] = ~two_hit_bank[bank_q[e]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_ready_q <= '0;
      act_ready_q <= '0;
      pre_ready_q <= '0;
      stg_ready_q <= '0;
      stg_held_q <= '0;
      stg_free_any_q <= 1'b0;
      aged_ready_q <= '0;
      precharge_ok_q <= '0;
    end else begin
      col_ready_q <= col_ready_d;
      act_ready_q <= act_ready_d;
      pre_ready_q <= pre_ready_d;
      stg_ready_q <= stg_ready_d;
      stg_held_q <= stg_held_d;
      stg_free_any_q <= |(stg_ready_d & ~stg_held_d);
      aged_ready_q <= aged_ready_d;
      precharge_ok_q <= precharge_ok_d;
    end
  end

  // per-bank summaries
  localparam int unsigned LEAVES = 1 << QW;

  function automatic logic [1:0] count_two(input logic [QD-1:0] bits);
    logic [LEAVES-1:0] any_level;
    logic [LEAVES-1:0] two_level;
    any_level = '0;
    two_level = '0;
    any_level[QD-1:0] = bits;
    for (int width = LEAVES / 2; width >= 1; width = width / 2) begin
      for (int n = 0; n < width; n++) begin
        two_level[n] = two_level[2*n] | two_level[2*n+1] | (any_level[2*n] & any_level[2*n+1]);
        any_level[n] = any_level[2*n] | any_level[2*n+1];
      end
    end
    return {two_level[0], any_level[0]};
  endfunction

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      for (int e = 0; e < QD; e++) in_bank[b][e] = (bank_q[e] == BW'(b));
      staged_bank[b] = |(live & staged_q & in_bank[b]);
    end
  end

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      logic [1:0] hits;
      hits = count_two(entry_hit & in_bank[b]);
      hit_part[b] = hits[0];
      two_hit_part[b] = hits[1];
      aged_part[b] = |(entry_aged & in_bank[b]);
      pre_need_part[b] = |(pre_ready_q & live & in_bank[b]);
    end
  end

  always_comb begin
    for (int b = 0; b < NB; b++) keep_part[b] = |(entry_eligible & entry_hit & in_bank[b]);
  end

  // the column candidate's entry is left out, the caller adds it back unless its last command goes
  logic [QD-1:0] queued_other;

  always_comb begin
    for (int e = 0; e < QD; e++) begin
      queued_other[e] = live[e] & ~(col_excl_valid & (col_excl_index == QW'(e)));
    end
    for (int b = 0; b < NB; b++) queued_part[b] = |(queued_other & in_bank[b]);
  end

  // pick stage
  logic [QD-1:0] stg_request;
  logic [QD-1:0] stg_free;
  logic [QD-1:0] stg_pick;
  logic [QD-1:0] col_grant;
  logic [QD-1:0] act_grant;
  logic [QD-1:0] pre_grant;
  logic [QD-1:0] stg_grant;
  logic [QD-1:0] aged_grant;
  logic [NB-1:0] col_bank_ok;
  logic [NB-1:0] act_bank_ok;
  logic [NB-1:0] pre_bank_ok;

  // Bank conditions are merged first, so each entry makes one lookup per command. The refresh
  // block arrives late and is left to the ready stage, because the candidate outputs already
  // hide a bank that became blocked since.
  assign col_bank_ok = bank_open & ~col_bank_block;
  assign act_bank_ok = ~bank_open & ~act_bank_block;
  assign pre_bank_ok = bank_open & ~pre_bank_block;

  always_comb begin
    for (int e = 0; e < QD; e++) begin
      logic mode_ok;
      logic excluded;
      if (WRITE) mode_ok = mode_write | (|rmw_q[e]);
      else mode_ok = ~mode_write;
      excluded = (col_excl_valid & (col_excl_index == QW'(e)))
          | (last_valid & (last_index == QW'(e)));
      col_request[e] = col_ready_q[e] & live[e] & mode_ok & ~excluded & col_bank_ok[bank_q[e]];
      act_request[e] = act_ready_q[e] & live[e] & act_bank_ok[bank_q[e]];
      pre_request[e] = pre_ready_q[e] & live[e] & pre_bank_ok[bank_q[e]];
      stg_request[e] = stg_ready_q[e] & live[e] & ~staged_q[e];
      stg_free[e] = stg_request[e] & ~stg_held_q[e];
      aged_request[e] = aged_ready_q[e] & live[e] & ~wait_q[e] & ~blocked_q[e];
    end
  end

  // Writes to a bank in its refresh wait go last. The choice is made in the ready stage to keep
  // the stage pick short, so a write loaded in the last cycle can leave the pick empty once.
  assign stg_pick = stg_free_any_q ? stg_free : stg_request;

  thb_sched_oldest #(
      .DEPTH(QD)
  ) u_col_oldest (
      .request(col_request),
      .older  (older),
      .outside(col_outside),
      .grant  (col_grant),
      .any    (col_any)
  );

  thb_sched_oldest #(
      .DEPTH(QD)
  ) u_act_oldest (
      .request(act_request),
      .older  (older),
      .outside(act_outside),
      .grant  (act_grant),
      .any    (act_any)
  );

  thb_sched_oldest #(
      .DEPTH(QD)
  ) u_pre_oldest (
      .request(pre_request),
      .older  (older),
      .outside(pre_outside),
      .grant  (pre_grant),
      .any    (pre_any)
  );

  thb_sched_oldest #(
      .DEPTH(QD)
  ) u_stg_oldest (
      .request(stg_pick),
      .older  (older),
      .outside('0),
      .grant  (stg_grant),
      .any    (stg_any)
  );

  thb_sched_oldest #(
      .DEPTH(QD)
  ) u_aged_oldest (
      .request(aged_request),
      .older  (older),
      .outside(aged_outside),
      .grant  (aged_grant),
      .any    (aged_win)
  );

  // winner fields
  always_comb begin
    col_index = '0;
    col_bank = '0;
    col_row = '0;
    col_col = '0;
    col_left = '0;
    col_rmw = '0;
    col_slot = '0;
    col_stage = '0;
    col_precharge_ok = 1'b0;
    col_yields = 1'b0;
    act_yields = 1'b0;
    act_pick_bank = '0;
    act_pick_row = '0;
    pre_yields = 1'b0;
    pre_pick_bank = '0;
    stg_index = '0;
    stg_bank = '0;
    stg_row = '0;
    stg_col = '0;
    stg_atoms = '0;
    stg_full = '0;
    stg_slot = '0;
    aged_index = '0;
    for (int e = 0; e < QD; e++) begin
      if (col_grant[e]) begin
        col_index = col_index | QW'(e);
        col_bank = col_bank | bank_q[e];
        col_row = col_row | row_q[e];
        col_col = col_col | col_q[e];
        col_left = col_left | left_q[e];
        col_rmw = col_rmw | rmw_q[e];
        col_slot = col_slot | slot_q[e];
        col_stage = col_stage | stage_q[e];
        col_precharge_ok = col_precharge_ok | precharge_ok_q[e];
        col_yields = col_yields | yields[e];
      end
      if (act_grant[e]) begin
        act_yields = act_yields | yields[e];
        act_pick_bank = act_pick_bank | bank_q[e];
        act_pick_row = act_pick_row | row_q[e];
      end
      if (pre_grant[e]) begin
        pre_yields = pre_yields | yields[e];
        pre_pick_bank = pre_pick_bank | bank_q[e];
      end
      if (stg_grant[e]) begin
        stg_index = stg_index | QW'(e);
        stg_bank  = stg_bank | bank_q[e];
        stg_row   = stg_row | row_q[e];
        stg_col   = stg_col | col_q[e];
        stg_atoms = stg_atoms | atoms_q[e];
        stg_full  = stg_full | full_q[e];
        stg_slot  = stg_slot | slot_q[e];
      end
      if (aged_grant[e]) begin
        aged_index = aged_index | QW'(e);
      end
    end
  end

  // a request blocked by the age cap cannot issue, so it neither asks for a mode nor holds one
  assign aged_any = |aged_request;
  assign chain_free_any = |(live & ~wait_q & ~blocked_q);
  assign empty = ~|valid_q;

`ifndef SYNTHESIS
  // the reset only disables these checks
  // verilator lint_off SYNCASYNCNET
  insert_into_free :
  assert property (@(posedge clk) disable iff (!rst_n) ins_valid |-> !valid_q[alloc_index]);

  one_tail_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      cam_match[0]
  ) && $onehot0(
      cam_match[1]
  ));

  col_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      col_grant
  ) && $onehot0(
      act_grant
  ) && $onehot0(
      pre_grant
  ) && $onehot0(
      stg_grant
  ));

  issue_to_live_entry :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> valid_q[issue_index]);

  // each column command of an entry goes out once
  issue_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid |-> (issue_rmw ? rmw_q[issue_index][issue_atom]
                               : left_q[issue_index][issue_atom]));

  done_after_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && done_write == WRITE |->
        valid_q[done_index] && rmw_q[done_index] == '0
        && (left_q[done_index] & ~(ATOMS_PER_LINE'(1) << (issue_atom))) == '0);

  if (WRITE) begin : g_write_checks
    wr_issue_staged :
    assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> staged_q[issue_index]);

    refresh_held_last :
    assert property (@(posedge clk) disable iff (!rst_n) |(stg_grant & stg_held_q) |-> stg_free == '0);
  end

  stage_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_valid |-> valid_q[stage_index] && !staged_q[stage_index] && !wait_q[stage_index]);
  // verilator lint_on SYNCASYNCNET
`endif

`ifndef SYNTHESIS
  // invariants of the induction proof
  logic [QD-1:0] order_broken;
  logic [QD-1:0] slot_shared;
  logic [QD-1:0] atoms_broken;

  always_comb begin
    for (int i = 0; i < QD; i++) begin
      order_broken[i] = 1'b0;
      slot_shared[i]  = 1'b0;
      for (int j = 0; j < QD; j++) begin
        if (live[i] && live[j] && older[i][j] && (older[j] & live & ~older[i]) != '0) begin
          order_broken[i] = 1'b1;
        end
        if (i != j && live[i] && live[j] && slot_q[i] == slot_q[j]) slot_shared[i] = 1'b1;
      end
      atoms_broken[i] = live[i] && (left_q[i] == '0 || (left_q[i] & ~atoms_q[i]) != '0
          || (full_q[i] & ~atoms_q[i]) != '0 || (rmw_q[i] & ~(atoms_q[i] & ~full_q[i])) != '0
          || (!staged_q[i] && rmw_q[i] != '0) || (staged_q[i] && wait_q[i]));
    end
  end

  // verilator lint_off SYNCASYNCNET
  order_transitive :
  assert property (@(posedge clk) disable iff (!rst_n) order_broken == '0);

  slot_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n) slot_shared == '0);

  entry_atoms_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) atoms_broken == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
