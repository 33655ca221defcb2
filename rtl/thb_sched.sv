module thb_sched
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT,
    parameter int unsigned PC = 0,
    parameter type rd_req_t = thb_rd_req_t,
    parameter type wr_req_t = thb_wr_req_t
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // rcfg is read only for its scheduler fields and ecc_enable, and the front end decodes pc
    input  thb_rcfg_t                                              rcfg,
    input  rd_req_t                                                rd_req,
    input  logic                                                   rd_req_valid,
    output logic                                                   rd_req_ready,
    input  wr_req_t                                                wr_req,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                   wr_req_valid,
    output logic                                                   wr_req_ready,
    output thb_fwd_t                                               fwd,
    input  logic                                                   fwd_ready,
    input  logic          [WDB_COUNT_WIDTH-1:0]                    wdb_count,
    input  logic          [  CFG.NUM_BANKS-1:0]                    bank_open,
    input  logic          [  CFG.NUM_BANKS-1:0][CFG.ROW_WIDTH-1:0] bank_row,
    input  logic          [  CFG.NUM_BANKS-1:0]                    act_soon,
    input  logic          [  CFG.NUM_BANKS-1:0]                    ref_block,
    output thb_row_cand_t                                          act_cand,
    output thb_row_cand_t                                          pre_cand,
    output thb_col_cand_t                                          col_cand,
    input  logic                                                   act_issue,
    input  logic                                                   pre_issue,
    input  logic                                                   col_issue,
    output thb_stg_load_t                                          stg_load,
    input  logic          [  STAGES_PER_PC-1:0]                    stg_idle,
    input  logic          [  STAGES_PER_PC-1:0]                    stg_ready,
    output logic          [  CFG.NUM_BANKS-1:0]                    bank_queued,
    output logic                                                   idle
);

  localparam int unsigned NB = CFG.NUM_BANKS;
  localparam int unsigned QD = CFG.QUEUE_DEPTH;
  localparam int unsigned RW = CFG.ROW_WIDTH;
  localparam int unsigned BW = $clog2(NB);
  localparam int unsigned QW = $clog2(QD);
  localparam int unsigned SW = ROB_IDX_WIDTH;

  // registered bank summaries
  logic [               NB-1:0]         bank_keep;
  logic [               NB-1:0]         bank_aged;
  logic [               NB-1:0]         bank_pre_need;

  // insertion
  logic                                 rd_insert;
  logic                                 wr_insert;
  logic                                 same_line;
  logic                                 rd_pred_valid;
  logic                                 rd_pred_write;
  logic [               QW-1:0]         rd_pred_index;
  logic                                 wr_pred_valid;
  logic                                 wr_pred_write;
  logic [               QW-1:0]         wr_pred_index;
  logic [               QD-1:0]         rdq_clear_tail;
  logic [               QD-1:0]         wrq_clear_tail;
  logic                                 rd_row_hit;
  logic                                 wr_row_hit;
  logic [QUEUE_COUNT_WIDTH-1:0]         rd_count;
  logic [QUEUE_COUNT_WIDTH-1:0]         wr_count;

  // candidate registers and the issue report
  logic                                 mode_write;
  logic                                 col_valid;
  logic                                 col_write;
  logic [               QW-1:0]         col_index;
  logic [               BW-1:0]         col_bank;
  logic                                 col_finish;
  logic                                 col_fire;
  logic                                 act_fire;
  logic [               BW-1:0]         act_bank;
  logic [               RW-1:0]         act_row;
  logic                                 last_valid;
  logic                                 last_write;
  logic [               QW-1:0]         last_index;
  logic                                 last_atom;
  logic                                 last_rmw;
  logic                                 last_done;
  logic                                 pick_busy;

  // queue interface
  logic [               QW-1:0]         rd_alloc;
  logic [                  1:0][QD-1:0] rdq_match;
  logic [                  1:0][QD-1:0] wrq_match;
  logic [   ATOMS_PER_LINE-1:0]         wrq_match_full;
  logic [    WDB_IDX_WIDTH-1:0]         wrq_match_slot;
  logic [               NB-1:0]         col_bank_block;
  logic [               NB-1:0]         act_bank_block;
  logic [               NB-1:0]         pre_bank_block;

  // picks from each queue
  logic                                 rdq_col_any;
  logic [               QW-1:0]         rdq_col_index;
  logic [               BW-1:0]         rdq_col_bank;
  logic [               RW-1:0]         rdq_col_row;
  logic [   LINE_COL_WIDTH-1:0]         rdq_col_col;
  logic [   ATOMS_PER_LINE-1:0]         rdq_col_left;
  logic [               SW-1:0]         rdq_col_slot;
  logic                                 rdq_col_precharge_ok;
  logic                                 rdq_col_yields;
  logic                                 wrq_col_any;
  logic [               QW-1:0]         wrq_col_index;
  logic [               BW-1:0]         wrq_col_bank;
  logic [               RW-1:0]         wrq_col_row;
  logic [   LINE_COL_WIDTH-1:0]         wrq_col_col;
  logic [   ATOMS_PER_LINE-1:0]         wrq_col_left;
  logic [   ATOMS_PER_LINE-1:0]         wrq_col_rmw;
  logic [    WDB_IDX_WIDTH-1:0]         wrq_col_slot;
  logic [  STAGE_IDX_WIDTH-1:0]         wrq_col_stage;
  logic                                 wrq_col_precharge_ok;
  logic                                 wrq_col_yields;
  logic                                 rdq_act_any;
  logic                                 rdq_act_yields;
  logic [               BW-1:0]         rdq_act_bank;
  logic [               RW-1:0]         rdq_act_row;
  logic                                 wrq_act_any;
  logic                                 wrq_act_yields;
  logic [               BW-1:0]         wrq_act_bank;
  logic [               RW-1:0]         wrq_act_row;
  logic                                 rdq_pre_any;
  logic                                 rdq_pre_yields;
  logic [               BW-1:0]         rdq_pre_bank;
  logic                                 wrq_pre_any;
  logic                                 wrq_pre_yields;
  logic [               BW-1:0]         wrq_pre_bank;
  logic                                 stg_any;
  logic [               QW-1:0]         stg_index;
  logic [               BW-1:0]         stg_bank;
  logic [               RW-1:0]         stg_row;
  logic [   LINE_COL_WIDTH-1:0]         stg_col;
  logic [   ATOMS_PER_LINE-1:0]         stg_atoms;
  logic [   ATOMS_PER_LINE-1:0]         stg_full;
  logic [    WDB_IDX_WIDTH-1:0]         stg_slot;
  logic                                 stage_load;
  logic [               QW-1:0]         stage_index;
  logic [  STAGE_IDX_WIDTH-1:0]         stage_pick;
  logic [   ATOMS_PER_LINE-1:0]         stage_merge;
  logic                                 rdq_aged_any;
  logic [               QW-1:0]         rdq_aged_index;
  logic                                 wrq_aged_any;
  logic [               QW-1:0]         wrq_aged_index;
  logic                                 wrq_aged_win;
  logic                                 rdq_chain_free;
  logic                                 wrq_chain_free;
  logic                                 rdq_empty;
  logic                                 wrq_empty;
  logic [               QD-1:0]         rdq_blocked;
  logic [               QD-1:0]         wrq_blocked;

  // request fields at this pseudo-channel's bank width
  logic [               BW-1:0]         rd_bank;
  logic [               RW-1:0]         rd_row;
  logic [               BW-1:0]         wr_bank;
  logic [               RW-1:0]         wr_row;

  assign rd_bank = rd_req.bank[BW-1:0];
  assign rd_row  = rd_req.row[RW-1:0];
  assign wr_bank = wr_req.bank[BW-1:0];
  assign wr_row  = wr_req.row[RW-1:0];

  thb_sched_insert #(
      .CFG(CFG)
  ) u_insert (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_req_valid  (rd_req_valid),
      .rd_req_ready  (rd_req_ready),
      .wr_req_valid  (wr_req_valid),
      .wr_req_ready  (wr_req_ready),
      .rd_bank       (rd_bank),
      .rd_row        (rd_row),
      .rd_col        (rd_req.col),
      .rd_atoms      (rd_req.atoms),
      .rd_rob        (rd_req.rob),
      .wr_bank       (wr_bank),
      .wr_row        (wr_row),
      .wr_col        (wr_req.col),
      .fwd           (fwd),
      .fwd_ready     (fwd_ready),
      .rd_alloc      (rd_alloc),
      .rdq_match     (rdq_match),
      .wrq_match     (wrq_match),
      .wrq_match_full(wrq_match_full),
      .wrq_match_slot(wrq_match_slot),
      .act_fire      (act_fire),
      .act_bank      (act_bank),
      .act_row       (act_row),
      .bank_row      (bank_row),
      .last_done     (last_done),
      .last_write    (last_write),
      .rd_insert     (rd_insert),
      .wr_insert     (wr_insert),
      .same_line     (same_line),
      .rd_pred_valid (rd_pred_valid),
      .rd_pred_write (rd_pred_write),
      .rd_pred_index (rd_pred_index),
      .wr_pred_valid (wr_pred_valid),
      .wr_pred_write (wr_pred_write),
      .wr_pred_index (wr_pred_index),
      .rdq_clear_tail(rdq_clear_tail),
      .wrq_clear_tail(wrq_clear_tail),
      .rd_row_hit    (rd_row_hit),
      .wr_row_hit    (wr_row_hit),
      .rd_count      (rd_count),
      .wr_count      (wr_count)
  );

  thb_sched_queues #(
      .CFG(CFG)
  ) u_queues (
      .clk                 (clk),
      .rst_n               (rst_n),
      .age_cap             (rcfg.sched.age_cap),
      .mode_write          (mode_write),
      .rd_insert           (rd_insert),
      .rd_bank             (rd_bank),
      .rd_row              (rd_row),
      .rd_col              (rd_req.col),
      .rd_atoms            (rd_req.atoms),
      .rd_rob              (rd_req.rob),
      .rd_pred_valid       (rd_pred_valid),
      .rd_pred_write       (rd_pred_write),
      .rd_pred_index       (rd_pred_index),
      .rd_row_hit          (rd_row_hit),
      .same_line           (same_line),
      .wr_insert           (wr_insert),
      .wr_bank             (wr_bank),
      .wr_row              (wr_row),
      .wr_col              (wr_req.col),
      .wr_atoms            (wr_req.atoms),
      .wr_full             (wr_req.full),
      .wr_wdb              (wr_req.wdb),
      .wr_pred_valid       (wr_pred_valid),
      .wr_pred_write       (wr_pred_write),
      .wr_pred_index       (wr_pred_index),
      .wr_row_hit          (wr_row_hit),
      .rd_alloc            (rd_alloc),
      .rdq_match           (rdq_match),
      .wrq_match           (wrq_match),
      .wrq_match_full      (wrq_match_full),
      .wrq_match_slot      (wrq_match_slot),
      .rdq_clear_tail      (rdq_clear_tail),
      .wrq_clear_tail      (wrq_clear_tail),
      .last_valid          (last_valid),
      .last_write          (last_write),
      .last_index          (last_index),
      .last_atom           (last_atom),
      .last_rmw            (last_rmw),
      .last_done           (last_done),
      .act_fire            (act_fire),
      .act_bank            (act_bank),
      .act_row             (act_row),
      .col_valid           (col_valid),
      .col_write           (col_write),
      .col_index           (col_index),
      .col_bank            (col_bank),
      .col_finish          (col_finish),
      .col_bank_block      (col_bank_block),
      .act_bank_block      (act_bank_block),
      .pre_bank_block      (pre_bank_block),
      .stage_load          (stage_load),
      .stage_index         (stage_index),
      .stage_pick          (stage_pick),
      .stage_merge         (stage_merge),
      .bank_open           (bank_open),
      .act_soon            (act_soon),
      .ref_block           (ref_block),
      .stg_ready           (stg_ready),
      .bank_keep           (bank_keep),
      .bank_aged           (bank_aged),
      .bank_pre_need       (bank_pre_need),
      .bank_queued         (bank_queued),
      .rdq_col_any         (rdq_col_any),
      .rdq_col_index       (rdq_col_index),
      .rdq_col_bank        (rdq_col_bank),
      .rdq_col_row         (rdq_col_row),
      .rdq_col_col         (rdq_col_col),
      .rdq_col_left        (rdq_col_left),
      .rdq_col_slot        (rdq_col_slot),
      .rdq_col_precharge_ok(rdq_col_precharge_ok),
      .rdq_col_yields      (rdq_col_yields),
      .wrq_col_any         (wrq_col_any),
      .wrq_col_index       (wrq_col_index),
      .wrq_col_bank        (wrq_col_bank),
      .wrq_col_row         (wrq_col_row),
      .wrq_col_col         (wrq_col_col),
      .wrq_col_left        (wrq_col_left),
      .wrq_col_rmw         (wrq_col_rmw),
      .wrq_col_slot        (wrq_col_slot),
      .wrq_col_stage       (wrq_col_stage),
      .wrq_col_precharge_ok(wrq_col_precharge_ok),
      .wrq_col_yields      (wrq_col_yields),
      .rdq_act_any         (rdq_act_any),
      .rdq_act_yields      (rdq_act_yields),
      .rdq_act_bank        (rdq_act_bank),
      .rdq_act_row         (rdq_act_row),
      .wrq_act_any         (wrq_act_any),
      .wrq_act_yields      (wrq_act_yields),
      .wrq_act_bank        (wrq_act_bank),
      .wrq_act_row         (wrq_act_row),
      .rdq_pre_any         (rdq_pre_any),
      .rdq_pre_yields      (rdq_pre_yields),
      .rdq_pre_bank        (rdq_pre_bank),
      .wrq_pre_any         (wrq_pre_any),
      .wrq_pre_yields      (wrq_pre_yields),
      .wrq_pre_bank        (wrq_pre_bank),
      .stg_any             (stg_any),
      .stg_index           (stg_index),
      .stg_bank            (stg_bank),
      .stg_row             (stg_row),
      .stg_col             (stg_col),
      .stg_atoms           (stg_atoms),
      .stg_full            (stg_full),
      .stg_slot            (stg_slot),
      .rdq_aged_any        (rdq_aged_any),
      .rdq_aged_index      (rdq_aged_index),
      .wrq_aged_any        (wrq_aged_any),
      .wrq_aged_index      (wrq_aged_index),
      .wrq_aged_win        (wrq_aged_win),
      .rdq_blocked         (rdq_blocked),
      .wrq_blocked         (wrq_blocked),
      .rdq_chain_free      (rdq_chain_free),
      .wrq_chain_free      (wrq_chain_free),
      .rdq_empty           (rdq_empty),
      .wrq_empty           (wrq_empty)
  );

  thb_sched_mode #(
      .CFG(CFG)
  ) u_mode (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_high      (rcfg.sched.wr_high),
      .wr_low       (rcfg.sched.wr_low),
      .wdb_high     (rcfg.sched.wdb_high),
      .wdb_count    (wdb_count),
      .wr_count     (wr_count),
      .rd_chain_free(rdq_chain_free),
      .wr_chain_free(wrq_chain_free),
      .rd_aged_any  (rdq_aged_any),
      .wr_aged_any  (wrq_aged_any),
      .wr_aged_win  (wrq_aged_win),
      .rd_aged_index(rdq_aged_index),
      .wr_aged_index(wrq_aged_index),
      .rd_blocked   (rdq_blocked),
      .wr_blocked   (wrq_blocked),
      .col_fire     (col_fire),
      .last_done    (last_done),
      .last_write   (last_write),
      .last_index   (last_index),
      .mode_write   (mode_write)
  );

  thb_sched_stage #(
      .CFG(CFG)
  ) u_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .ecc_enable(rcfg.ecc_enable),
      .pick_valid(stg_any),
      .pick_index(stg_index),
      .pick_bank (stg_bank),
      .pick_row  (stg_row),
      .pick_col  (stg_col),
      .pick_atoms(stg_atoms),
      .pick_full (stg_full),
      .pick_slot (stg_slot),
      .stg_idle  (stg_idle),
      .load_valid(stage_load),
      .load_index(stage_index),
      .load_stage(stage_pick),
      .load_merge(stage_merge),
      .stg_load  (stg_load)
  );

  thb_sched_pick #(
      .CFG(CFG),
      .PC (PC)
  ) u_pick (
      .clk                 (clk),
      .rst_n               (rst_n),
      .page                (rcfg.sched.page),
      .mode_write          (mode_write),
      .queues_empty        ((rd_count == '0) && (wr_count == '0)),
      .rd_insert           (rd_insert),
      .rd_pred_valid       (rd_pred_valid),
      .rd_alloc            (rd_alloc),
      .rd_bank             (rd_bank),
      .rd_row              (rd_row),
      .rd_col              (rd_req.col),
      .rd_atoms            (rd_req.atoms),
      .rd_rob              (rd_req.rob),
      .bank_open           (bank_open),
      .bank_row            (bank_row),
      .act_soon            (act_soon),
      .ref_block           (ref_block),
      .keep_bank           (bank_keep),
      .aged_bank           (bank_aged),
      .pre_need            (bank_pre_need),
      .rdq_col_any         (rdq_col_any),
      .rdq_col_index       (rdq_col_index),
      .rdq_col_bank        (rdq_col_bank),
      .rdq_col_row         (rdq_col_row),
      .rdq_col_col         (rdq_col_col),
      .rdq_col_left        (rdq_col_left),
      .rdq_col_slot        (rdq_col_slot),
      .rdq_col_precharge_ok(rdq_col_precharge_ok),
      .rdq_col_yields      (rdq_col_yields),
      .wrq_col_any         (wrq_col_any),
      .wrq_col_index       (wrq_col_index),
      .wrq_col_bank        (wrq_col_bank),
      .wrq_col_row         (wrq_col_row),
      .wrq_col_col         (wrq_col_col),
      .wrq_col_left        (wrq_col_left),
      .wrq_col_rmw         (wrq_col_rmw),
      .wrq_col_slot        (wrq_col_slot),
      .wrq_col_stage       (wrq_col_stage),
      .wrq_col_precharge_ok(wrq_col_precharge_ok),
      .wrq_col_yields      (wrq_col_yields),
      .rdq_act_any         (rdq_act_any),
      .rdq_act_yields      (rdq_act_yields),
      .rdq_act_bank        (rdq_act_bank),
      .rdq_act_row         (rdq_act_row),
      .wrq_act_any         (wrq_act_any),
      .wrq_act_yields      (wrq_act_yields),
      .wrq_act_bank        (wrq_act_bank),
      .wrq_act_row         (wrq_act_row),
      .rdq_pre_any         (rdq_pre_any),
      .rdq_pre_yields      (rdq_pre_yields),
      .rdq_pre_bank        (rdq_pre_bank),
      .wrq_pre_any         (wrq_pre_any),
      .wrq_pre_yields      (wrq_pre_yields),
      .wrq_pre_bank        (wrq_pre_bank),
      .act_cand            (act_cand),
      .pre_cand            (pre_cand),
      .col_cand            (col_cand),
      .act_issue           (act_issue),
      .pre_issue           (pre_issue),
      .col_issue           (col_issue),
      .col_valid           (col_valid),
      .col_write           (col_write),
      .col_index           (col_index),
      .col_bank            (col_bank),
      .col_finish          (col_finish),
      .col_fire            (col_fire),
      .act_fire            (act_fire),
      .act_bank            (act_bank),
      .act_row             (act_row),
      .last_valid          (last_valid),
      .last_write          (last_write),
      .last_index          (last_index),
      .last_atom           (last_atom),
      .last_rmw            (last_rmw),
      .last_done           (last_done),
      .col_bank_block      (col_bank_block),
      .act_bank_block      (act_bank_block),
      .pre_bank_block      (pre_bank_block),
      .busy                (pick_busy)
  );

  assign idle = rdq_empty & wrq_empty & ~pick_busy;

`ifndef SYNTHESIS
  // the reset only disables these checks
  // verilator lint_off SYNCASYNCNET
  write_needs_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_issue && (col_cand.cmd == COL_WR || col_cand.cmd == COL_WRA) |->
        stg_ready[col_cand.tag.stage]);

  counts_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_count == '0) == rdq_empty && (wr_count == '0) == wrq_empty);
  // verilator lint_on SYNCASYNCNET
`endif

`ifndef SYNTHESIS
  // invariants of the induction proof
  // verilator lint_off SYNCASYNCNET
  counts_are_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) rd_count == QUEUE_COUNT_WIDTH'($countones(
      u_queues.u_rdq.valid_q
  )) && wr_count == QUEUE_COUNT_WIDTH'($countones(
      u_queues.u_wrq.valid_q
  )));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
