module thb_sched_pick
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT,
    parameter int unsigned PC = 0,
    localparam int unsigned NB = CFG.NUM_BANKS,
    localparam int unsigned QD = CFG.QUEUE_DEPTH,
    localparam int unsigned RW = CFG.ROW_WIDTH,
    localparam int unsigned BW = $clog2(NB),
    localparam int unsigned QW = $clog2(QD),
    localparam int unsigned SW = ROB_IDX_WIDTH
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  thb_page_e                                   page,
    input  logic                                        mode_write,
    input  logic                                        queues_empty,
    input  logic                                        rd_insert,
    input  logic                                        rd_pred_valid,
    input  logic          [             QW-1:0]         rd_alloc,
    input  logic          [             BW-1:0]         rd_bank,
    input  logic          [             RW-1:0]         rd_row,
    input  logic          [ LINE_COL_WIDTH-1:0]         rd_col,
    input  logic          [ ATOMS_PER_LINE-1:0]         rd_atoms,
    input  logic          [             SW-1:0]         rd_rob,
    input  logic          [             NB-1:0]         bank_open,
    input  logic          [             NB-1:0][RW-1:0] bank_row,
    input  logic          [             NB-1:0]         act_soon,
    input  logic          [             NB-1:0]         ref_block,
    input  logic          [             NB-1:0]         keep_bank,
    input  logic          [             NB-1:0]         aged_bank,
    input  logic          [             NB-1:0]         pre_need,
    input  logic                                        rdq_col_any,
    input  logic          [             QW-1:0]         rdq_col_index,
    input  logic          [             BW-1:0]         rdq_col_bank,
    input  logic          [             RW-1:0]         rdq_col_row,
    input  logic          [ LINE_COL_WIDTH-1:0]         rdq_col_col,
    input  logic          [ ATOMS_PER_LINE-1:0]         rdq_col_left,
    input  logic          [             SW-1:0]         rdq_col_slot,
    input  logic                                        rdq_col_precharge_ok,
    input  logic                                        rdq_col_yields,
    input  logic                                        wrq_col_any,
    input  logic          [             QW-1:0]         wrq_col_index,
    input  logic          [             BW-1:0]         wrq_col_bank,
    input  logic          [             RW-1:0]         wrq_col_row,
    input  logic          [ LINE_COL_WIDTH-1:0]         wrq_col_col,
    input  logic          [ ATOMS_PER_LINE-1:0]         wrq_col_left,
    input  logic          [ ATOMS_PER_LINE-1:0]         wrq_col_rmw,
    input  logic          [  WDB_IDX_WIDTH-1:0]         wrq_col_slot,
    input  logic          [STAGE_IDX_WIDTH-1:0]         wrq_col_stage,
    input  logic                                        wrq_col_precharge_ok,
    input  logic                                        wrq_col_yields,
    input  logic                                        rdq_act_any,
    input  logic                                        rdq_act_yields,
    input  logic          [             BW-1:0]         rdq_act_bank,
    input  logic          [             RW-1:0]         rdq_act_row,
    input  logic                                        wrq_act_any,
    input  logic                                        wrq_act_yields,
    input  logic          [             BW-1:0]         wrq_act_bank,
    input  logic          [             RW-1:0]         wrq_act_row,
    input  logic                                        rdq_pre_any,
    input  logic                                        rdq_pre_yields,
    input  logic          [             BW-1:0]         rdq_pre_bank,
    input  logic                                        wrq_pre_any,
    input  logic                                        wrq_pre_yields,
    input  logic          [             BW-1:0]         wrq_pre_bank,
    output thb_row_cand_t                               act_cand,
    output thb_row_cand_t                               pre_cand,
    output thb_col_cand_t                               col_cand,
    input  logic                                        act_issue,
    input  logic                                        pre_issue,
    input  logic                                        col_issue,
    output logic                                        col_valid,
    output logic                                        col_write,
    output logic          [             QW-1:0]         col_index,
    output logic          [             BW-1:0]         col_bank,
    output logic                                        col_finish,
    output logic                                        col_fire,
    output logic                                        act_fire,
    output logic          [             BW-1:0]         act_bank,
    output logic          [             RW-1:0]         act_row,
    output logic                                        last_valid,
    output logic                                        last_write,
    output logic          [             QW-1:0]         last_index,
    output logic                                        last_atom,
    output logic                                        last_rmw,
    output logic                                        last_done,
    output logic          [             NB-1:0]         col_bank_block,
    output logic          [             NB-1:0]         act_bank_block,
    output logic          [             NB-1:0]         pre_bank_block,
    output logic                                        busy
);

  typedef struct packed {
    logic                       valid;
    logic                       write;
    logic [QW-1:0]              index;
    thb_col_cmd_e               cmd;
    logic [BW-1:0]              bank;
    logic [RW-1:0]              row;
    logic [LINE_COL_WIDTH-1:0]  col;
    logic                       atom;
    logic                       first;
    logic                       last;
    logic                       more;
    logic                       completes;
    logic                       rmw;
    logic                       precharge;
    logic                       yields;
    logic [STAGE_IDX_WIDTH-1:0] stage;
    logic [SW-1:0]              slot;
  } column_t;

  typedef struct packed {
    logic          valid;
    logic          yields;
    logic [BW-1:0] bank;
    logic [RW-1:0] row;
  } row_t;

  // candidate registers and the issue report
  column_t          col_q;
  row_t             act_q;
  row_t             pre_q;
  logic             pre_fresh_q;
  logic             pick_stale_q;
  logic             last_valid_q;
  logic             last_write_q;
  logic    [QW-1:0] last_index_q;
  logic             last_atom_q;
  logic             last_rmw_q;
  logic             last_completes_q;

  // The queues apply an issued column command one cycle late, from the last_* registers, so that
  // col_issue stays out of the insert decision. A request that meets a line whose last command
  // issues in this cycle links behind it and is released one cycle later.
  assign col_fire  = col_issue & col_q.valid;
  assign last_done = last_valid_q & last_completes_q;

  always_comb begin
    col_bank_block = '0;
    act_bank_block = '0;
    pre_bank_block = '0;
    if (pre_q.valid) begin
      col_bank_block[pre_q.bank] = 1'b1;
      pre_bank_block[pre_q.bank] = 1'b1;
    end
    if (col_q.valid && col_q.precharge) col_bank_block[col_q.bank] = 1'b1;
    if (col_q.valid) pre_bank_block[col_q.bank] = 1'b1;
    if (act_q.valid) act_bank_block[act_q.bank] = 1'b1;
  end

  // empty-queue bypass
  logic bypass;
  logic bypass_col;
  logic bypass_act;
  logic bypass_pre;
  logic bypass_hit;
  logic act_shortcut;

  assign bypass = rd_insert & queues_empty & ~col_q.valid & ~act_q.valid & ~pre_q.valid;
  assign bypass_hit = bank_open[rd_bank] & (bank_row[rd_bank] == rd_row);
  assign bypass_col = bypass & bypass_hit & ~ref_block[rd_bank];
  assign bypass_act = (bypass | act_shortcut) & ~bank_open[rd_bank] & act_soon[rd_bank]
      & ~ref_block[rd_bank];

  assign bypass_pre = bypass & bank_open[rd_bank] & ~bypass_hit & ~ref_block[rd_bank];

  // auto-precharge choice for a line
  function automatic logic precharge_for(input thb_page_e page_policy, input logic precharge_ok);
    case (page_policy)
      PAGE_CLOSED: precharge_for = 1'b1;
      PAGE_ADAPTIVE: precharge_for = precharge_ok;
      default: precharge_for = 1'b0;
    endcase
  endfunction

  function automatic thb_col_cmd_e column_cmd(input logic write, input logic rmw, input logic last,
                                              input logic precharge);
    if (rmw || !write) begin
      column_cmd = (last && precharge && !rmw) ? COL_RDA : COL_RD;
    end else begin
      column_cmd = (last && precharge) ? COL_WRA : COL_WR;
    end
  endfunction

  // column pick across the two queues, the read wins a tie
  column_t col_pick;
  column_t col_pick_read;
  column_t col_pick_write;
  column_t col_bypass;
  column_t col_next_atom;
  column_t col_d;

  // both offers are built in full and the age compare selects at the end
  always_comb begin
    logic [ATOMS_PER_LINE-1:0] group;
    col_pick_write = '0;
    col_pick_write.valid = 1'b1;
    col_pick_write.write = 1'b1;
    col_pick_write.first = 1'b1;
    col_pick_write.index = wrq_col_index;
    col_pick_write.bank = wrq_col_bank;
    col_pick_write.row = wrq_col_row;
    col_pick_write.col = wrq_col_col;
    col_pick_write.rmw = |wrq_col_rmw;
    col_pick_write.stage = wrq_col_stage;
    col_pick_write.yields = wrq_col_yields;
    col_pick_write.slot = SW'(wrq_col_slot);
    group = col_pick_write.rmw ? wrq_col_rmw : wrq_col_left;
    col_pick_write.precharge = ~col_pick_write.rmw & precharge_for(page, wrq_col_precharge_ok);
    col_pick_write.atom = ~group[0];
    col_pick_write.more = &group;
    col_pick_write.last = ~col_pick_write.more;
    col_pick_write.completes = col_pick_write.last & ~col_pick_write.rmw;
    col_pick_write.cmd =
        column_cmd(1'b1, col_pick_write.rmw, col_pick_write.last, col_pick_write.precharge);

    col_pick_read = '0;
    col_pick_read.valid = 1'b1;
    col_pick_read.first = 1'b1;
    col_pick_read.index = rdq_col_index;
    col_pick_read.bank = rdq_col_bank;
    col_pick_read.row = rdq_col_row;
    col_pick_read.col = rdq_col_col;
    col_pick_read.slot = rdq_col_slot;
    col_pick_read.yields = rdq_col_yields;
    col_pick_read.precharge = precharge_for(page, rdq_col_precharge_ok);
    col_pick_read.atom = ~rdq_col_left[0];
    col_pick_read.more = &rdq_col_left;
    col_pick_read.last = ~col_pick_read.more;
    col_pick_read.completes = col_pick_read.last;
    col_pick_read.cmd = column_cmd(1'b0, 1'b0, col_pick_read.last, col_pick_read.precharge);

    if (wrq_col_any) col_pick = col_pick_write;
    else col_pick = col_pick_read;
    col_pick.valid = rdq_col_any | wrq_col_any;

    col_bypass = '0;
    col_bypass.valid = 1'b1;
    col_bypass.index = rd_alloc;
    col_bypass.bank = rd_bank;
    col_bypass.row = rd_row;
    col_bypass.col = rd_col;
    col_bypass.slot = rd_rob;
    col_bypass.first = 1'b1;
    col_bypass.atom = ~rd_atoms[0];
    col_bypass.more = &rd_atoms;
    col_bypass.last = ~col_bypass.more;
    col_bypass.completes = col_bypass.last;
    col_bypass.precharge = precharge_for(page, 1'b1);
    col_bypass.cmd = column_cmd(1'b0, 1'b0, col_bypass.last, col_bypass.precharge);

    col_next_atom = col_q;
    col_next_atom.atom = 1'b1;
    col_next_atom.first = 1'b0;
    col_next_atom.more = 1'b0;
    col_next_atom.last = 1'b1;
    col_next_atom.completes = ~col_q.rmw;
    col_next_atom.cmd = column_cmd(col_q.write, col_q.rmw, 1'b1, col_q.precharge);
  end

  // The pick settles last, so it passes a single mux. A line that lost its bank is dropped and
  // picked again later.
  logic    col_keep;
  logic    col_reload;
  logic    col_blocked;
  column_t col_other;

  // a line not yet started gives way when an older aged request comes to own its bank
  assign col_blocked = col_q.first & col_q.yields & aged_bank[col_q.bank];
  assign col_keep = col_q.valid & bank_open[col_q.bank] & ~(col_q.first & ref_block[col_q.bank])
      & ~col_blocked;
  assign col_reload = col_fire ? ~col_q.more : ~col_keep;

  always_comb begin
    if (col_reload) col_other = col_bypass;
    else if (col_fire) col_other = col_next_atom;
    else col_other = col_q;
    col_d = (col_reload && !bypass_col) ? col_pick : col_other;
  end

  // activate pick
  row_t act_pick;
  row_t act_d;
  logic act_withdraw;
  logic act_blocked;
  logic act_free;
  logic act_straight;

  always_comb begin
    act_pick.valid = rdq_act_any | wrq_act_any;
    act_pick.yields = wrq_act_any ? wrq_act_yields : rdq_act_yields;
    act_pick.bank = wrq_act_any ? wrq_act_bank : rdq_act_bank;
    act_pick.row = wrq_act_any ? wrq_act_row : rdq_act_row;
  end

  // A read may also go straight to a free activate register when the pick has nothing to offer.
  // The pick sees a read two cycles after its insertion and one cycle after read mode begins, so a
  // read queued in the last cycle or a last cycle in write mode holds the shortcut off. A read
  // that went into the register itself does not, and neither does a write, which cannot count for
  // an ACT in read mode before it holds a staging register.
  assign act_shortcut = rd_insert & ~rd_pred_valid & ~mode_write & ~pick_stale_q
      & ~act_pick.valid & ~aged_bank[rd_bank] & ~(act_q.valid & act_q.bank == rd_bank);

  assign act_blocked = act_q.yields & aged_bank[act_q.bank];
  assign act_withdraw = act_q.valid & ~act_issue
      & (bank_open[act_q.bank] | ref_block[act_q.bank] | ~act_soon[act_q.bank] | act_blocked);
  assign act_free = ~act_q.valid | act_issue | act_withdraw;
  assign act_straight = act_free & bypass_act;

  always_comb begin
    act_d = act_q;
    if (act_straight) begin
      act_d.valid = 1'b1;
      act_d.yields = 1'b1;
      act_d.bank = rd_bank;
      act_d.row = rd_row;
    end
    if (act_free && !bypass_act) act_d = act_pick;
  end

  // precharge pick
  row_t pre_pick;
  row_t pre_d;
  logic pre_withdraw;
  logic pre_blocked;
  logic pre_column_bank;

  // the ready vectors lag the column pick, so a precharge that meets the column candidate's bank
  // is held back at the output and dropped
  assign pre_column_bank = pre_q.valid & col_q.valid & (pre_q.bank == col_q.bank);

  always_comb begin
    pre_pick.valid = rdq_pre_any | wrq_pre_any;
    pre_pick.yields = wrq_pre_any ? wrq_pre_yields : rdq_pre_yields;
    pre_pick.bank = wrq_pre_any ? wrq_pre_bank : rdq_pre_bank;
    pre_pick.row = '0;
  end

  // the need summary has not seen an entry that came in through the bypass yet
  assign pre_blocked = pre_q.yields & aged_bank[pre_q.bank];
  assign pre_withdraw = pre_q.valid & ~pre_issue
      & (~bank_open[pre_q.bank] | ref_block[pre_q.bank] | pre_column_bank | pre_blocked
         | (~pre_fresh_q & (keep_bank[pre_q.bank] | ~pre_need[pre_q.bank])));

  always_comb begin
    pre_d = pre_q;
    if ((!pre_q.valid || pre_issue || pre_withdraw) && bypass_pre) begin
      pre_d.valid = 1'b1;
      pre_d.yields = 1'b0;
      pre_d.bank = rd_bank;
      pre_d.row = '0;
    end
    if ((!pre_q.valid || pre_issue || pre_withdraw) && !bypass_pre) pre_d = pre_pick;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_q <= '0;
      act_q <= '0;
      pre_q <= '0;
      pre_fresh_q <= 1'b0;
      pick_stale_q <= 1'b0;
      last_valid_q <= 1'b0;
      last_write_q <= 1'b0;
      last_index_q <= '0;
      last_atom_q <= 1'b0;
      last_rmw_q <= 1'b0;
      last_completes_q <= 1'b0;
    end else begin
      col_q <= col_d;
      act_q <= act_d;
      pre_q <= pre_d;
      pre_fresh_q <= bypass_pre & (~pre_q.valid | pre_issue | pre_withdraw);
      pick_stale_q <= (rd_insert & ~act_straight) | mode_write;
      last_valid_q <= col_fire;
      last_write_q <= col_q.write;
      last_index_q <= col_q.index;
      last_atom_q <= col_q.atom;
      last_rmw_q <= col_q.rmw;
      last_completes_q <= col_q.completes;
    end
  end

  // candidate outputs
  always_comb begin
    col_cand = '0;
    col_cand.valid = col_q.valid & ~(col_q.first & ref_block[col_q.bank]) & ~col_blocked;
    col_cand.cmd = col_q.cmd;
    col_cand.pc = PC[0];
    col_cand.bank = MAX_BANK_WIDTH'(col_q.bank);
    col_cand.row = MAX_ROW_WIDTH'(col_q.row);
    col_cand.col = {col_q.col, col_q.atom};
    col_cand.tag.rmw = col_q.rmw;
    col_cand.tag.stage = col_q.stage;
    col_cand.tag.rob = col_q.write ? '0 : col_q.slot;
    col_cand.tag.wdb = col_q.write ? col_q.slot[WDB_IDX_WIDTH-1:0] : '0;
    col_cand.tag.atom = col_q.atom;
    col_cand.tag.last = col_q.last;

    act_cand = '0;
    act_cand.valid = act_q.valid & ~ref_block[act_q.bank] & ~act_blocked;
    act_cand.cmd = ROW_ACT;
    act_cand.pc = PC[0];
    act_cand.bank = MAX_BANK_WIDTH'(act_q.bank);
    act_cand.row = MAX_ROW_WIDTH'(act_q.row);

    pre_cand = '0;
    pre_cand.valid = pre_q.valid & ~pre_column_bank & ~pre_blocked;
    pre_cand.cmd = ROW_PRE;
    pre_cand.pc = PC[0];
    pre_cand.bank = MAX_BANK_WIDTH'(pre_q.bank);
  end

  assign col_valid = col_q.valid;
  assign col_write = col_q.write;
  assign col_index = col_q.index;
  assign col_bank = col_q.bank;
  assign col_finish = col_fire & col_q.completes;
  assign act_fire = act_issue & act_q.valid;
  assign act_bank = act_q.bank;
  assign act_row = act_q.row;
  assign last_valid = last_valid_q;
  assign last_write = last_write_q;
  assign last_index = last_index_q;
  assign last_atom = last_atom_q;
  assign last_rmw = last_rmw_q;
  assign busy = col_q.valid | act_q.valid | pre_q.valid;

`ifndef SYNTHESIS
  // the reset only disables these checks
  // verilator lint_off SYNCASYNCNET
  issue_only_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    (col_issue |-> col_cand.valid) and (act_issue |-> act_cand.valid)
        and (pre_issue |-> pre_cand.valid));

  column_to_open_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_issue |-> bank_open[col_q.bank] && bank_row[col_q.bank] == col_q.row);

  precharge_not_column_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    pre_cand.valid && col_cand.valid |-> pre_cand.bank != col_cand.bank);

  // the output mask above would hide a lost bank block, so the pick is checked as well
  precharge_pick_not_column_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    pre_pick.valid && col_q.valid |-> pre_pick.bank != col_q.bank);

  column_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_q.valid && !col_issue && bank_open[col_q.bank]
        && !(col_q.first && ref_block[col_q.bank]) && !col_blocked |=> col_q == $past(
      col_q
  ));

  activate_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_q.valid && !act_issue && !bank_open[act_q.bank] && !ref_block[act_q.bank]
        && act_soon[act_q.bank] && !act_blocked |=> act_q == $past(
      act_q
  ));

  // the shortcut never passes a read that the pick cannot see yet
  shortcut_after_seen_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mode_write || (rd_insert && !act_straight)) ##1 act_free |-> !act_shortcut);

  precharge_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    pre_q.valid && !pre_issue && bank_open[pre_q.bank] && !ref_block[pre_q.bank]
        && !pre_column_bank && !pre_blocked
        && (pre_fresh_q || (!keep_bank[pre_q.bank] && pre_need[pre_q.bank]))
        |=> pre_q == $past(
      pre_q
  ));
  // verilator lint_on SYNCASYNCNET
`endif

`ifndef SYNTHESIS
  // invariants of the induction proof
  // verilator lint_off SYNCASYNCNET
  column_fields_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_q.valid |-> col_q.last == !col_q.more && col_q.completes == (col_q.last && !col_q.rmw)
        && (col_q.first || (col_q.atom && col_q.last))
        && (!col_q.rmw || (col_q.write && !col_q.precharge))
        && col_q.cmd == column_cmd(
      col_q.write, col_q.rmw, col_q.last, col_q.precharge
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
