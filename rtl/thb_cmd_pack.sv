module thb_cmd_pack
  import thb_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  thb_row_cand_t [NUM_ROW_CAND-1:0]                   row_cand,
    input  thb_col_cand_t [NUM_COL_CAND-1:0]                   col_cand,
    input  logic          [NUM_ROW_CAND-1:0][   NUM_SLOTS-1:0] row_ok,
    input  logic          [NUM_COL_CAND-1:0][   NUM_SLOTS-1:0] col_ok,
    input  logic          [    NUM_CAND-1:0][    NUM_CAND-1:0] pair_cross,
    input  logic          [NUM_ROW_CAND-1:0][NUM_COL_CAND-1:0] pair_same,
    input  logic          [      NUM_PC-1:0]                   rd_room,
    output logic          [NUM_ROW_CAND-1:0]                   row_issue,
    output logic          [NUM_COL_CAND-1:0]                   col_issue,
    output logic          [NUM_COL_CAND-1:0]                   col_in_slot1,
    output thb_row_slot_t [   NUM_SLOTS-1:0]                   issue_row,
    output thb_col_slot_t [   NUM_SLOTS-1:0]                   issue_col
);

  typedef logic [NUM_ROW_CAND-1:0] row_vec_t;
  typedef logic [NUM_COL_CAND-1:0] col_vec_t;
  typedef row_vec_t [NUM_ROW_CAND:0] row_per_row_t;
  typedef row_vec_t [NUM_COL_CAND:0] row_per_col_t;
  typedef col_vec_t [NUM_ROW_CAND:0] col_per_row_t;
  typedef col_vec_t [NUM_COL_CAND:0] col_per_col_t;

  // maintenance and init first, then ACT ahead of PRE, the PC in turn first
  function automatic row_vec_t pick_row(input row_vec_t eligible, input logic turn);
    int unsigned order[NUM_ROW_CAND];
    row_vec_t    pick;
    order[0] = RC_MAINT;
    order[1] = RC_INIT;
    order[2] = turn ? RC_ACT1 : RC_ACT0;
    order[3] = turn ? RC_ACT0 : RC_ACT1;
    order[4] = turn ? RC_PRE1 : RC_PRE0;
    order[5] = turn ? RC_PRE0 : RC_PRE1;
    pick = '0;
    for (int rank = NUM_ROW_CAND - 1; rank >= 0; rank--) begin
      if (eligible[order[rank]]) begin
        pick = '0;
        pick[order[rank]] = 1'b1;
      end
    end
    return pick;
  endfunction

  function automatic col_vec_t pick_col(input col_vec_t eligible, input logic turn);
    int unsigned order[NUM_COL_CAND];
    col_vec_t    pick;
    order[0] = CC_INIT;
    order[1] = turn ? CC_PC1 : CC_PC0;
    order[2] = turn ? CC_PC0 : CC_PC1;
    pick = '0;
    for (int rank = NUM_COL_CAND - 1; rank >= 0; rank--) begin
      if (eligible[order[rank]]) begin
        pick = '0;
        pick[order[rank]] = 1'b1;
      end
    end
    return pick;
  endfunction

  // selects by a one-hot pick, the last option standing for no pick
  function automatic row_vec_t row_by_row(input row_vec_t select, input row_per_row_t options);
    row_vec_t pick;
    pick = options[NUM_ROW_CAND] & {NUM_ROW_CAND{select == '0}};
    for (int unsigned i = 0; i < NUM_ROW_CAND; i++) begin
      pick |= options[i] & {NUM_ROW_CAND{select[i]}};
    end
    return pick;
  endfunction

  function automatic row_vec_t row_by_col(input col_vec_t select, input row_per_col_t options);
    row_vec_t pick;
    pick = options[NUM_COL_CAND] & {NUM_ROW_CAND{select == '0}};
    for (int unsigned j = 0; j < NUM_COL_CAND; j++) begin
      pick |= options[j] & {NUM_ROW_CAND{select[j]}};
    end
    return pick;
  endfunction

  function automatic col_vec_t col_by_row(input row_vec_t select, input col_per_row_t options);
    col_vec_t pick;
    pick = options[NUM_ROW_CAND] & {NUM_COL_CAND{select == '0}};
    for (int unsigned i = 0; i < NUM_ROW_CAND; i++) begin
      pick |= options[i] & {NUM_COL_CAND{select[i]}};
    end
    return pick;
  endfunction

  function automatic col_vec_t col_by_col(input col_vec_t select, input col_per_col_t options);
    col_vec_t pick;
    pick = options[NUM_COL_CAND] & {NUM_COL_CAND{select == '0}};
    for (int unsigned j = 0; j < NUM_COL_CAND; j++) begin
      pick |= options[j] & {NUM_COL_CAND{select[j]}};
    end
    return pick;
  endfunction

  function automatic logic is_read(input thb_col_cmd_e cmd);
    return cmd == COL_RD || cmd == COL_RDA;
  endfunction

  logic                         row_turn;
  logic                         col_turn;
  logic         [   NUM_PC-1:0] act_placed;
  logic         [   NUM_PC-1:0] act_missed;
  logic         [   NUM_PC-1:0] col_placed;
  logic         [   NUM_PC-1:0] col_missed;
  logic                         row_pass;
  logic                         col_pass;
  row_vec_t                     row_offer;
  col_vec_t                     col_offer;
  row_vec_t                     row_is_act;
  row_vec_t     [NUM_SLOTS-1:0] row_legal;
  col_vec_t     [NUM_SLOTS-1:0] col_legal;
  row_per_row_t                 row_cross;
  col_per_row_t                 row_cross_col;
  row_per_col_t                 col_cross_row;
  col_per_col_t                 col_cross;
  col_per_row_t                 col_pick0_if;
  row_per_row_t                 row_pick1_if;
  col_per_row_t                 col_pick1_if;
  row_vec_t                     row_pick0;
  row_vec_t                     row_pick1;
  col_vec_t                     col_pick0;
  col_vec_t                     col_pick1;
  row_vec_t     [NUM_SLOTS-1:0] row_pick;
  col_vec_t     [NUM_SLOTS-1:0] col_pick;

  // offers, reads only with room in the tag FIFO
  always_comb begin
    for (int unsigned i = 0; i < NUM_ROW_CAND; i++) begin
      row_offer[i]  = row_cand[i].valid;
      row_is_act[i] = row_cand[i].cmd == ROW_ACT;
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        row_legal[s][i] = row_ok[i][s];
      end
    end
    for (int unsigned j = 0; j < NUM_COL_CAND; j++) begin
      col_offer[j] = col_cand[j].valid && !(is_read(col_cand[j].cmd) && !rd_room[col_cand[j].pc]);
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        col_legal[s][j] = col_ok[j][s];
      end
    end
  end

  // what each possible slot 0 pick takes from slot 1, the last entry for no pick
  // An ACT in slot 0 also holds row slot 1, and a pick is never placed twice.
  always_comb begin
    for (int unsigned i = 0; i <= NUM_ROW_CAND; i++) begin
      row_cross[i]     = '0;
      row_cross_col[i] = '0;
      if (i < NUM_ROW_CAND) begin
        row_cross[i]     = pair_cross[i][NUM_ROW_CAND-1:0] | {NUM_ROW_CAND{row_is_act[i]}};
        row_cross[i][i]  = 1'b1;
        row_cross_col[i] = pair_cross[i][NUM_CAND-1:NUM_ROW_CAND];
      end
    end
    for (int unsigned j = 0; j <= NUM_COL_CAND; j++) begin
      col_cross_row[j] = '0;
      col_cross[j]     = '0;
      if (j < NUM_COL_CAND) begin
        col_cross_row[j] = pair_cross[NUM_ROW_CAND+j][NUM_ROW_CAND-1:0];
        col_cross[j]     = pair_cross[NUM_ROW_CAND+j][NUM_CAND-1:NUM_ROW_CAND];
        col_cross[j][j]  = 1'b1;
      end
    end
  end

  // slot 0, the column pick made for each row pick at once
  always_comb begin
    for (int unsigned i = 0; i <= NUM_ROW_CAND; i++) begin
      col_vec_t blocked;
      blocked = (i < NUM_ROW_CAND) ? pair_same[i] : '0;
      col_pick0_if[i] = pick_col(col_offer & col_legal[0] & ~blocked, col_turn);
    end
  end

  assign row_pick0 = pick_row(row_offer & row_legal[0], row_turn);
  assign col_pick0 = col_by_row(row_pick0, col_pick0_if);

  // slot 1 for every slot 0 outcome
  // Both slot 1 picks are made for each pair of slot 0 picks and for each row pick of slot 1, and
  // the slot 0 picks select among them last, so slot 1 settles one select after row_pick0.
  always_comb begin
    for (int unsigned i = 0; i <= NUM_ROW_CAND; i++) begin
      row_per_col_t row_if_col;
      col_per_col_t col_if_col;
      for (int unsigned j = 0; j <= NUM_COL_CAND; j++) begin
        row_vec_t     row_free;
        col_vec_t     col_free;
        row_vec_t     row_choice;
        col_per_row_t col_if_row;
        row_free   = row_offer & row_legal[1] & ~row_cross[i] & ~col_cross_row[j];
        col_free   = col_offer & col_legal[1] & ~row_cross_col[i] & ~col_cross[j];
        row_choice = pick_row(row_free, row_turn);
        for (int unsigned k = 0; k <= NUM_ROW_CAND; k++) begin
          col_vec_t blocked;
          blocked = (k < NUM_ROW_CAND) ? pair_same[k] : '0;
          col_if_row[k] = pick_col(col_free & ~blocked, col_turn);
        end
        row_if_col[j] = row_choice;
        col_if_col[j] = col_by_row(row_choice, col_if_row);
      end
      row_pick1_if[i] = row_by_col(col_pick0_if[i], row_if_col);
      col_pick1_if[i] = col_by_col(col_pick0_if[i], col_if_col);
    end
  end

  assign row_pick1 = row_by_row(row_pick0, row_pick1_if);
  assign col_pick1 = col_by_row(row_pick0, col_pick1_if);

  // placed commands
  assign row_pick = {row_pick1, row_pick0};
  assign col_pick = {col_pick1, col_pick0};
  assign col_in_slot1 = col_pick1;
  assign row_issue = row_pick0 | row_pick1;
  assign col_issue = col_pick0 | col_pick1;

  // contests between the PCs, ACTs on the row bus
  assign act_placed = {row_issue[RC_ACT1], row_issue[RC_ACT0]};
  assign col_placed = {col_issue[CC_PC1], col_issue[CC_PC0]};

  always_comb begin
    act_missed[0] = row_offer[RC_ACT0] && (row_legal[0][RC_ACT0] || row_legal[1][RC_ACT0]);
    act_missed[1] = row_offer[RC_ACT1] && (row_legal[0][RC_ACT1] || row_legal[1][RC_ACT1]);
    col_missed[0] = col_offer[CC_PC0] && (col_legal[0][CC_PC0] || col_legal[1][CC_PC0]);
    col_missed[1] = col_offer[CC_PC1] && (col_legal[0][CC_PC1] || col_legal[1][CC_PC1]);
    act_missed = act_missed & ~act_placed;
    col_missed = col_missed & ~col_placed;
    row_pass = act_placed[row_turn] && act_missed[!row_turn];
    col_pass = col_placed[col_turn] && col_missed[!col_turn];
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      logic [$bits(thb_row_slot_t)-1:0] row_bits;
      logic [$bits(thb_col_slot_t)-1:0] col_bits;
      row_bits = '0;
      col_bits = '0;
      for (int unsigned i = 0; i < NUM_ROW_CAND; i++) begin
        row_bits |= {$bits(thb_row_slot_t) {row_pick[s][i]}} &
            {row_cand[i].cmd, row_cand[i].pc, row_cand[i].bank, row_cand[i].row};
      end
      for (int unsigned j = 0; j < NUM_COL_CAND; j++) begin
        col_bits |= {$bits(thb_col_slot_t) {col_pick[s][j]}} &
            {col_cand[j].cmd, col_cand[j].pc, col_cand[j].bank, col_cand[j].col, col_cand[j].mr_op};
      end
      issue_row[s] = thb_row_slot_t'(row_bits);
      issue_col[s] = thb_col_slot_t'(col_bits);
    end
  end

  // the turn of a bus passes to a PC whose allowed offer lost to the other PC
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_turn <= 1'b0;
    end else if (row_pass) begin
      row_turn <= !row_turn;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_turn <= 1'b0;
    end else if (col_pass) begin
      col_turn <= !col_turn;
    end
  end

  // assertions
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_assert
    a_one_row_per_slot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(row_pick[s]));
    a_one_col_per_slot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(col_pick[s]));
    a_row_pick_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        (row_pick[s] & ~(row_offer & row_legal[s])) == '0);
    a_col_pick_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        (col_pick[s] & ~(col_offer & col_legal[s])) == '0);
  end

  // the turn holder is never passed over while it can take slot 0
  a_row_turn_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !row_offer[RC_MAINT] && !row_offer[RC_INIT] && row_offer[row_turn ? RC_ACT1 : RC_ACT0] &&
      row_legal[0][row_turn ? RC_ACT1 : RC_ACT0] |-> row_issue[row_turn ? RC_ACT1 : RC_ACT0]);
  a_col_turn_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_pick0 == '0 && !col_offer[CC_INIT] && col_offer[col_turn ? CC_PC1 : CC_PC0] &&
      col_legal[0][col_turn ? CC_PC1 : CC_PC0] |-> col_issue[col_turn ? CC_PC1 : CC_PC0]);

  // a scheduler PRE never takes slot 0 from an ACT that the rules allow there
  a_act_ahead_of_pre :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_pick0[RC_PRE0] || row_pick0[RC_PRE1] |->
      !(row_offer[RC_ACT0] && row_legal[0][RC_ACT0]) &&
      !(row_offer[RC_ACT1] && row_legal[0][RC_ACT1]));

  a_row_once :
  assert property (@(posedge clk) disable iff (!rst_n) (row_pick0 & row_pick1) == '0);
  a_col_once :
  assert property (@(posedge clk) disable iff (!rst_n) (col_pick0 & col_pick1) == '0);
  a_act_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_row[0].cmd == ROW_ACT |-> issue_row[1].cmd == ROW_NOP);

  for (genvar a = 0; a < NUM_CAND; a++) begin : g_cross_assert
    for (genvar b = 0; b < NUM_CAND; b++) begin : g_b
      if (a < NUM_ROW_CAND && b < NUM_ROW_CAND) begin : g_rr
        a_cross :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(row_pick0[a] && row_pick1[b] && pair_cross[a][b]));
      end else if (a < NUM_ROW_CAND) begin : g_rc
        a_cross :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(row_pick0[a] && col_pick1[b-NUM_ROW_CAND] && pair_cross[a][b]));
      end else if (b < NUM_ROW_CAND) begin : g_cr
        a_cross :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(col_pick0[a-NUM_ROW_CAND] && row_pick1[b] && pair_cross[a][b]));
      end else begin : g_cc
        a_cross :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(col_pick0[a-NUM_ROW_CAND] && col_pick1[b-NUM_ROW_CAND] && pair_cross[a][b]));
      end
    end
  end

  for (genvar i = 0; i < NUM_ROW_CAND; i++) begin : g_same_assert
    for (genvar j = 0; j < NUM_COL_CAND; j++) begin : g_j
      a_same :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(((row_pick0[i] && col_pick0[j]) || (row_pick1[i] && col_pick1[j])) &&
            pair_same[i][j]));
    end
  end

endmodule
