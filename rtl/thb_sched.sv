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
  localparam int unsigned MIN_BATCH = 4;
  localparam logic [QUEUE_COUNT_WIDTH-1:0] QUEUE_FULL = QUEUE_COUNT_WIDTH'(QD);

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

  // registered state
  column_t                                       col_q;
  row_t                                          act_q;
  row_t                                          pre_q;
  logic                                          pre_fresh_q;
  logic                                          inserted_last_q;
  thb_stg_load_t                                 stg_load_q;
  logic          [QUEUE_COUNT_WIDTH-1:0]         rd_count_q;
  logic          [QUEUE_COUNT_WIDTH-1:0]         wr_count_q;
  logic                                          rd_ready_q;
  logic                                          wr_ready_q;
  logic                                          last_valid_q;
  logic                                          last_write_q;
  logic          [               QW-1:0]         last_index_q;
  logic                                          last_atom_q;
  logic                                          last_rmw_q;
  logic                                          last_completes_q;
  logic                                          mode_write_q;
  logic                                          hold_q;
  logic                                          hold_write_q;
  logic          [               QW-1:0]         hold_index_q;
  logic                                          hold_done_q;
  logic          [                  2:0]         batch_q;
  logic          [               NB-1:0]         keep_bank_q;
  logic          [               NB-1:0]         aged_bank_q;
  logic          [               NB-1:0]         pre_need_q;
  logic          [               NB-1:0]         bank_queued_q;

  // queue interface
  logic          [               QW-1:0]         rd_alloc;
  logic          [                  1:0][QD-1:0] rdq_match;
  logic          [                  1:0][QD-1:0] wrq_match;
  logic          [   ATOMS_PER_LINE-1:0]         wrq_match_full;
  logic          [    WDB_IDX_WIDTH-1:0]         wrq_match_slot;
  logic          [               NB-1:0]         rdq_hit_part;
  logic          [               NB-1:0]         wrq_hit_part;
  logic          [               NB-1:0]         rdq_two_part;
  logic          [               NB-1:0]         wrq_two_part;
  logic          [               NB-1:0]         rdq_keep_part;
  logic          [               NB-1:0]         wrq_keep_part;
  logic          [               NB-1:0]         rdq_aged_part;
  logic          [               NB-1:0]         wrq_aged_part;
  logic          [               NB-1:0]         rdq_need_part;
  logic          [               NB-1:0]         wrq_need_part;
  logic          [               NB-1:0]         rdq_queued_part;
  logic          [               NB-1:0]         wrq_queued_part;
  logic          [               NB-1:0]         keep_bank;
  logic          [               NB-1:0]         two_hit_bank;
  logic          [               NB-1:0]         aged_bank;
  logic          [               NB-1:0]         pre_need_bank;
  logic          [               NB-1:0]         col_bank_block;
  logic          [               NB-1:0]         act_bank_block;
  logic          [               NB-1:0]         pre_bank_block;

  // picks from each queue
  logic                                          rdq_col_any;
  logic          [               QW-1:0]         rdq_col_index;
  logic          [               BW-1:0]         rdq_col_bank;
  logic          [               RW-1:0]         rdq_col_row;
  logic          [   LINE_COL_WIDTH-1:0]         rdq_col_col;
  logic          [   ATOMS_PER_LINE-1:0]         rdq_col_left;
  logic          [               SW-1:0]         rdq_col_slot;
  logic                                          rdq_col_precharge_ok;
  logic                                          rdq_col_yields;
  logic                                          wrq_col_any;
  logic          [               QW-1:0]         wrq_col_index;
  logic          [               BW-1:0]         wrq_col_bank;
  logic          [               RW-1:0]         wrq_col_row;
  logic          [   LINE_COL_WIDTH-1:0]         wrq_col_col;
  logic          [   ATOMS_PER_LINE-1:0]         wrq_col_left;
  logic          [   ATOMS_PER_LINE-1:0]         wrq_col_rmw;
  logic          [    WDB_IDX_WIDTH-1:0]         wrq_col_slot;
  logic          [  STAGE_IDX_WIDTH-1:0]         wrq_col_stage;
  logic                                          wrq_col_precharge_ok;
  logic                                          wrq_col_yields;
  logic                                          rdq_act_any;
  logic                                          rdq_act_yields;
  logic          [               BW-1:0]         rdq_act_bank;
  logic          [               RW-1:0]         rdq_act_row;
  logic                                          wrq_act_any;
  logic                                          wrq_act_yields;
  logic          [               BW-1:0]         wrq_act_bank;
  logic          [               RW-1:0]         wrq_act_row;
  logic                                          rdq_pre_any;
  logic                                          rdq_pre_yields;
  logic          [               BW-1:0]         rdq_pre_bank;
  logic                                          wrq_pre_any;
  logic                                          wrq_pre_yields;
  logic          [               BW-1:0]         wrq_pre_bank;
  logic                                          stg_any;
  logic          [               QW-1:0]         stg_index;
  logic          [               BW-1:0]         stg_bank;
  logic          [               RW-1:0]         stg_row;
  logic          [   LINE_COL_WIDTH-1:0]         stg_col;
  logic          [   ATOMS_PER_LINE-1:0]         stg_atoms;
  logic          [   ATOMS_PER_LINE-1:0]         stg_full;
  logic          [    WDB_IDX_WIDTH-1:0]         stg_slot;
  logic                                          rdq_aged_any;
  logic          [               QW-1:0]         rdq_aged_index;
  logic                                          rdq_aged_win;
  logic                                          wrq_aged_any;
  logic          [               QW-1:0]         wrq_aged_index;
  logic                                          wrq_aged_win;
  logic                                          rdq_chain_free;
  logic                                          wrq_chain_free;
  logic                                          rdq_empty;
  logic                                          wrq_empty;

  // order across the two queues
  logic          [               QD-1:0]         rdq_live;
  logic          [               QD-1:0]         wrq_live;
  logic          [               QD-1:0][BW-1:0] rdq_bank;
  logic          [               QD-1:0][BW-1:0] wrq_bank;
  logic          [               QD-1:0]         rdq_blocked;
  logic          [               QD-1:0]         wrq_blocked;
  logic          [               QD-1:0]         rdq_later;
  logic          [               QD-1:0]         wrq_later;
  logic          [               QD-1:0]         rdq_col_request;
  logic          [               QD-1:0]         wrq_col_request;
  logic          [               QD-1:0]         rdq_act_request;
  logic          [               QD-1:0]         wrq_act_request;
  logic          [               QD-1:0]         rdq_pre_request;
  logic          [               QD-1:0]         wrq_pre_request;
  logic          [               QD-1:0]         rdq_col_outside;
  logic          [               QD-1:0]         wrq_col_outside;
  logic          [               QD-1:0]         rdq_act_outside;
  logic          [               QD-1:0]         wrq_act_outside;
  logic          [               QD-1:0]         rdq_pre_outside;
  logic          [               QD-1:0]         wrq_pre_outside;
  logic          [               QD-1:0]         rdq_aged_request;
  logic          [               QD-1:0]         wrq_aged_request;
  logic          [               QD-1:0]         rdq_aged_outside;
  logic          [               QD-1:0]         wrq_aged_outside;

  // queue outputs left open
  logic          [               QW-1:0]         wr_alloc;
  logic          [   ATOMS_PER_LINE-1:0]         rdq_match_full_unused;
  logic          [               SW-1:0]         rdq_match_slot_unused;
  logic          [   ATOMS_PER_LINE-1:0]         rdq_col_rmw_unused;
  logic          [  STAGE_IDX_WIDTH-1:0]         rdq_col_stage_unused;
  logic                                          rdq_stg_any_unused;
  logic          [               QW-1:0]         rdq_stg_index_unused;
  logic          [               BW-1:0]         rdq_stg_bank_unused;
  logic          [               RW-1:0]         rdq_stg_row_unused;
  logic          [   LINE_COL_WIDTH-1:0]         rdq_stg_col_unused;
  logic          [   ATOMS_PER_LINE-1:0]         rdq_stg_atoms_unused;
  logic          [   ATOMS_PER_LINE-1:0]         rdq_stg_full_unused;
  logic          [               SW-1:0]         rdq_stg_slot_unused;

  // request fields at this pseudo-channel's bank width
  logic          [               BW-1:0]         rd_bank;
  logic          [               RW-1:0]         rd_row;
  logic          [               BW-1:0]         wr_bank;
  logic          [               RW-1:0]         wr_row;

  assign rd_bank = rd_req.bank[BW-1:0];
  assign rd_row  = rd_req.row[RW-1:0];
  assign wr_bank = wr_req.bank[BW-1:0];
  assign wr_row  = wr_req.row[RW-1:0];

  // insertion
  logic          rd_fire;
  logic          wr_fire;
  logic          rd_pred_valid;
  logic          rd_pred_write;
  logic [QW-1:0] rd_pred_index;
  logic          wr_pred_valid;
  logic          wr_pred_write;
  logic [QW-1:0] wr_pred_index;
  logic          forward;
  logic          rd_insert;
  logic          same_line;
  logic          rd_row_hit;
  logic          wr_row_hit;
  logic [QD-1:0] rdq_clear_tail;
  logic [QD-1:0] wrq_clear_tail;

  function automatic logic [QW-1:0] encode(input logic [QD-1:0] onehot);
    logic [QW-1:0] index;
    index = '0;
    for (int e = 0; e < QD; e++) begin
      if (onehot[e]) index = index | QW'(e);
    end
    return index;
  endfunction

  assign rd_fire = rd_req_valid & rd_ready_q;
  assign wr_fire = wr_req_valid & wr_ready_q;

  // The queues apply an issued column command one cycle late, from the last_* registers, so that
  // col_issue stays out of the insert decision. A request that meets a line whose last command
  // issues in this cycle links behind it and is released one cycle later.
  logic col_fire;
  logic last_done;

  assign col_fire = col_issue & col_q.valid;
  assign last_done = last_valid_q & last_completes_q;

  assign rd_pred_valid = |rdq_match[0] | |wrq_match[0];
  assign rd_pred_write = |wrq_match[0];
  assign rd_pred_index = encode(rdq_match[0] | wrq_match[0]);

  assign forward = rd_fire & rd_pred_write & fwd_ready
      & ((wrq_match_full & rd_req.atoms) == rd_req.atoms);
  assign rd_insert = rd_fire & ~forward;

  // the read is older than a write of its line that arrives in the same cycle
  assign same_line = rd_insert & wr_fire & (rd_bank == wr_bank) & (rd_row == wr_row)
      & (rd_req.col == wr_req.col);

  always_comb begin
    if (same_line) begin
      wr_pred_valid = 1'b1;
      wr_pred_write = 1'b0;
      wr_pred_index = rd_alloc;
    end else begin
      wr_pred_valid = |rdq_match[1] | |wrq_match[1];
      wr_pred_write = |wrq_match[1];
      wr_pred_index = encode(rdq_match[1] | wrq_match[1]);
    end
  end

  assign rdq_clear_tail = (rd_insert ? rdq_match[0] : '0) | (wr_fire ? rdq_match[1] : '0);
  assign wrq_clear_tail = (rd_insert ? wrq_match[0] : '0) | (wr_fire ? wrq_match[1] : '0);

  // row hit as the bank will be after this cycle's activate
  always_comb begin
    if (act_issue && act_q.valid && act_q.bank == rd_bank) rd_row_hit = (act_q.row == rd_row);
    else rd_row_hit = (bank_row[rd_bank] == rd_row);
    if (act_issue && act_q.valid && act_q.bank == wr_bank) wr_row_hit = (act_q.row == wr_row);
    else wr_row_hit = (bank_row[wr_bank] == wr_row);
  end

  assign fwd.valid = forward;
  assign fwd.rob = rd_req.rob;
  assign fwd.wdb = wrq_match_slot;

  // per-bank summaries over both queues, registered before the ready stage uses them
  assign keep_bank = rdq_keep_part | wrq_keep_part;
  assign two_hit_bank = rdq_two_part | wrq_two_part | (rdq_hit_part & wrq_hit_part);
  assign aged_bank = rdq_aged_part | wrq_aged_part;
  assign pre_need_bank = rdq_need_part | wrq_need_part;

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

  // write staging
  logic                       stage_free;
  logic [STAGE_IDX_WIDTH-1:0] stage_pick;
  logic                       stage_load;
  logic [ ATOMS_PER_LINE-1:0] stage_merge;

  always_comb begin
    stage_free = 1'b0;
    stage_pick = '0;
    for (int k = STAGES_PER_PC - 1; k >= 0; k--) begin
      if (stg_idle[k] && !(stg_load_q.valid && stg_load_q.stage == STAGE_IDX_WIDTH'(k))) begin
        stage_free = 1'b1;
        stage_pick = STAGE_IDX_WIDTH'(k);
      end
    end
  end

  assign stage_load  = stg_any & stage_free;
  assign stage_merge = rcfg.ecc_enable ? (stg_atoms & ~stg_full) : '0;

  thb_sched_queue #(
      .CFG(CFG),
      .WRITE(1'b0),
      .SLOT_WIDTH(ROB_IDX_WIDTH)
  ) u_rdq (
      .clk             (clk),
      .rst_n           (rst_n),
      .age_cap         (rcfg.sched.age_cap),
      .mode_write      (mode_write_q),
      .ins_valid       (rd_insert),
      .ins_bank        (rd_bank),
      .ins_row         (rd_row),
      .ins_col         (rd_req.col),
      .ins_atoms       (rd_req.atoms),
      .ins_full        ('0),
      .ins_slot        (rd_req.rob),
      .ins_tail        (~same_line),
      .ins_pred_valid  (rd_pred_valid),
      .ins_pred_write  (rd_pred_write),
      .ins_pred_index  (rd_pred_index),
      .ins_row_hit     (rd_row_hit),
      .alloc_index     (rd_alloc),
      .cam_bank        ({wr_bank, rd_bank}),
      .cam_row         ({wr_row, rd_row}),
      .cam_col         ({wr_req.col, rd_req.col}),
      .cam_match       (rdq_match),
      .cam_full        (rdq_match_full_unused),
      .cam_slot        (rdq_match_slot_unused),
      .clear_tail      (rdq_clear_tail),
      .done_valid      (last_done),
      .done_write      (last_write_q),
      .done_index      (last_index_q),
      .issue_valid     (last_valid_q & ~last_write_q),
      .issue_index     (last_index_q),
      .issue_rmw       (last_rmw_q),
      .issue_atom      (last_atom_q),
      .act_valid       (act_issue & act_q.valid),
      .act_bank        (act_q.bank),
      .act_row         (act_q.row),
      .stage_valid     (1'b0),
      .stage_index     ('0),
      .stage_number    ('0),
      .stage_merge     ('0),
      .bank_open       (bank_open),
      .act_soon        (act_soon),
      .ref_block       (ref_block),
      .stg_ready       (stg_ready),
      .keep_bank       (keep_bank_q),
      .two_hit_bank    (two_hit_bank),
      .aged_bank       (aged_bank_q),
      .cross_later     (rdq_later),
      .hit_part        (rdq_hit_part),
      .two_hit_part    (rdq_two_part),
      .keep_part       (rdq_keep_part),
      .aged_part       (rdq_aged_part),
      .pre_need_part   (rdq_need_part),
      .queued_part     (rdq_queued_part),
      .col_excl_valid  (col_q.valid & ~col_q.write),
      .col_excl_index  (col_q.index),
      .last_valid      (last_valid_q & ~last_write_q),
      .last_index      (last_index_q),
      .col_bank_block  (col_bank_block),
      .act_bank_block  (act_bank_block),
      .pre_bank_block  (pre_bank_block),
      .col_outside     (rdq_col_outside),
      .act_outside     (rdq_act_outside),
      .pre_outside     (rdq_pre_outside),
      .live            (rdq_live),
      .entry_bank      (rdq_bank),
      .blocked         (rdq_blocked),
      .col_request     (rdq_col_request),
      .act_request     (rdq_act_request),
      .pre_request     (rdq_pre_request),
      .col_any         (rdq_col_any),
      .col_index       (rdq_col_index),
      .col_bank        (rdq_col_bank),
      .col_row         (rdq_col_row),
      .col_col         (rdq_col_col),
      .col_left        (rdq_col_left),
      .col_rmw         (rdq_col_rmw_unused),
      .col_slot        (rdq_col_slot),
      .col_stage       (rdq_col_stage_unused),
      .col_precharge_ok(rdq_col_precharge_ok),
      .col_yields      (rdq_col_yields),
      .act_any         (rdq_act_any),
      .act_yields      (rdq_act_yields),
      .act_pick_bank   (rdq_act_bank),
      .act_pick_row    (rdq_act_row),
      .pre_any         (rdq_pre_any),
      .pre_yields      (rdq_pre_yields),
      .pre_pick_bank   (rdq_pre_bank),
      .stg_any         (rdq_stg_any_unused),
      .stg_index       (rdq_stg_index_unused),
      .stg_bank        (rdq_stg_bank_unused),
      .stg_row         (rdq_stg_row_unused),
      .stg_col         (rdq_stg_col_unused),
      .stg_atoms       (rdq_stg_atoms_unused),
      .stg_full        (rdq_stg_full_unused),
      .stg_slot        (rdq_stg_slot_unused),
      .aged_outside    (rdq_aged_outside),
      .aged_request    (rdq_aged_request),
      .aged_any        (rdq_aged_any),
      .aged_win        (rdq_aged_win),
      .aged_index      (rdq_aged_index),
      .chain_free_any  (rdq_chain_free),
      .empty           (rdq_empty)
  );

  thb_sched_queue #(
      .CFG(CFG),
      .WRITE(1'b1),
      .SLOT_WIDTH(WDB_IDX_WIDTH)
  ) u_wrq (
      .clk             (clk),
      .rst_n           (rst_n),
      .age_cap         (rcfg.sched.age_cap),
      .mode_write      (mode_write_q),
      .ins_valid       (wr_fire),
      .ins_bank        (wr_bank),
      .ins_row         (wr_row),
      .ins_col         (wr_req.col),
      .ins_atoms       (wr_req.atoms),
      .ins_full        (wr_req.full),
      .ins_slot        (wr_req.wdb),
      .ins_tail        (1'b1),
      .ins_pred_valid  (wr_pred_valid),
      .ins_pred_write  (wr_pred_write),
      .ins_pred_index  (wr_pred_index),
      .ins_row_hit     (wr_row_hit),
      .alloc_index     (wr_alloc),
      .cam_bank        ({wr_bank, rd_bank}),
      .cam_row         ({wr_row, rd_row}),
      .cam_col         ({wr_req.col, rd_req.col}),
      .cam_match       (wrq_match),
      .cam_full        (wrq_match_full),
      .cam_slot        (wrq_match_slot),
      .clear_tail      (wrq_clear_tail),
      .done_valid      (last_done),
      .done_write      (last_write_q),
      .done_index      (last_index_q),
      .issue_valid     (last_valid_q & last_write_q),
      .issue_index     (last_index_q),
      .issue_rmw       (last_rmw_q),
      .issue_atom      (last_atom_q),
      .act_valid       (act_issue & act_q.valid),
      .act_bank        (act_q.bank),
      .act_row         (act_q.row),
      .stage_valid     (stage_load),
      .stage_index     (stg_index),
      .stage_number    (stage_pick),
      .stage_merge     (stage_merge),
      .bank_open       (bank_open),
      .act_soon        (act_soon),
      .ref_block       (ref_block),
      .stg_ready       (stg_ready),
      .keep_bank       (keep_bank_q),
      .two_hit_bank    (two_hit_bank),
      .aged_bank       (aged_bank_q),
      .cross_later     (wrq_later),
      .hit_part        (wrq_hit_part),
      .two_hit_part    (wrq_two_part),
      .keep_part       (wrq_keep_part),
      .aged_part       (wrq_aged_part),
      .pre_need_part   (wrq_need_part),
      .queued_part     (wrq_queued_part),
      .col_excl_valid  (col_q.valid & col_q.write),
      .col_excl_index  (col_q.index),
      .last_valid      (last_valid_q & last_write_q),
      .last_index      (last_index_q),
      .col_bank_block  (col_bank_block),
      .act_bank_block  (act_bank_block),
      .pre_bank_block  (pre_bank_block),
      .col_outside     (wrq_col_outside),
      .act_outside     (wrq_act_outside),
      .pre_outside     (wrq_pre_outside),
      .live            (wrq_live),
      .entry_bank      (wrq_bank),
      .blocked         (wrq_blocked),
      .col_request     (wrq_col_request),
      .act_request     (wrq_act_request),
      .pre_request     (wrq_pre_request),
      .col_any         (wrq_col_any),
      .col_index       (wrq_col_index),
      .col_bank        (wrq_col_bank),
      .col_row         (wrq_col_row),
      .col_col         (wrq_col_col),
      .col_left        (wrq_col_left),
      .col_rmw         (wrq_col_rmw),
      .col_slot        (wrq_col_slot),
      .col_stage       (wrq_col_stage),
      .col_precharge_ok(wrq_col_precharge_ok),
      .col_yields      (wrq_col_yields),
      .act_any         (wrq_act_any),
      .act_yields      (wrq_act_yields),
      .act_pick_bank   (wrq_act_bank),
      .act_pick_row    (wrq_act_row),
      .pre_any         (wrq_pre_any),
      .pre_yields      (wrq_pre_yields),
      .pre_pick_bank   (wrq_pre_bank),
      .stg_any         (stg_any),
      .stg_index       (stg_index),
      .stg_bank        (stg_bank),
      .stg_row         (stg_row),
      .stg_col         (stg_col),
      .stg_atoms       (stg_atoms),
      .stg_full        (stg_full),
      .stg_slot        (stg_slot),
      .aged_outside    (wrq_aged_outside),
      .aged_request    (wrq_aged_request),
      .aged_any        (wrq_aged_any),
      .aged_win        (wrq_aged_win),
      .aged_index      (wrq_aged_index),
      .chain_free_any  (wrq_chain_free),
      .empty           (wrq_empty)
  );

  thb_sched_cross #(
      .CFG(CFG)
  ) u_cross (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_insert      (rd_insert),
      .rd_index       (rd_alloc),
      .wr_insert      (wr_fire),
      .wr_index       (wr_alloc),
      .rd_live        (rdq_live),
      .wr_live        (wrq_live),
      .rd_bank        (rdq_bank),
      .wr_bank        (wrq_bank),
      .rd_col_request (rdq_col_request),
      .wr_col_request (wrq_col_request),
      .rd_act_request (rdq_act_request),
      .wr_act_request (wrq_act_request),
      .rd_pre_request (rdq_pre_request),
      .wr_pre_request (wrq_pre_request),
      .rd_aged_request(rdq_aged_request),
      .wr_aged_request(wrq_aged_request),
      .rd_col_beaten  (rdq_col_outside),
      .wr_col_beaten  (wrq_col_outside),
      .rd_act_beaten  (rdq_act_outside),
      .wr_act_beaten  (wrq_act_outside),
      .rd_pre_beaten  (rdq_pre_outside),
      .wr_pre_beaten  (wrq_pre_outside),
      .rd_aged_beaten (rdq_aged_outside),
      .wr_aged_beaten (wrq_aged_outside),
      .rd_bank_later  (rdq_later),
      .wr_bank_later  (wrq_later)
  );

  // empty-queue bypass
  logic bypass;
  logic bypass_col;
  logic bypass_act;
  logic bypass_pre;
  logic bypass_hit;
  logic act_shortcut;

  assign bypass = rd_insert & (rd_count_q == '0) & (wr_count_q == '0) & ~col_q.valid
      & ~act_q.valid & ~pre_q.valid;
  assign bypass_hit = bank_open[rd_bank] & (bank_row[rd_bank] == rd_row);
  assign bypass_col = bypass & bypass_hit & ~ref_block[rd_bank];
  assign bypass_act = (bypass | act_shortcut) & ~bank_open[rd_bank] & act_soon[rd_bank]
      & ~ref_block[rd_bank];

  assign bypass_pre = bypass & bank_open[rd_bank] & ~bypass_hit & ~ref_block[rd_bank];

  // auto-precharge choice for a line
  function automatic logic precharge_for(input thb_page_e page, input logic precharge_ok);
    case (page)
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
    col_pick_write.precharge = ~col_pick_write.rmw &
        precharge_for(rcfg.sched.page, wrq_col_precharge_ok);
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
    col_pick_read.precharge = precharge_for(rcfg.sched.page, rdq_col_precharge_ok);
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
    col_bypass.col = rd_req.col;
    col_bypass.slot = rd_req.rob;
    col_bypass.first = 1'b1;
    col_bypass.atom = ~rd_req.atoms[0];
    col_bypass.more = &rd_req.atoms;
    col_bypass.last = ~col_bypass.more;
    col_bypass.completes = col_bypass.last;
    col_bypass.precharge = precharge_for(rcfg.sched.page, 1'b1);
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
  assign col_blocked = col_q.first & col_q.yields & aged_bank_q[col_q.bank];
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

  always_comb begin
    act_pick.valid = rdq_act_any | wrq_act_any;
    act_pick.yields = wrq_act_any ? wrq_act_yields : rdq_act_yields;
    act_pick.bank = wrq_act_any ? wrq_act_bank : rdq_act_bank;
    act_pick.row = wrq_act_any ? wrq_act_row : rdq_act_row;
  end

  // a read may also go straight to a free activate register when the pick has nothing to offer
  // and nothing came in last cycle, since the pick cannot see that entry yet
  assign act_shortcut = rd_insert & ~rd_pred_valid & ~mode_write_q & ~inserted_last_q
      & ~act_pick.valid & ~aged_bank_q[rd_bank] & ~(act_q.valid & act_q.bank == rd_bank);

  assign act_blocked = act_q.yields & aged_bank_q[act_q.bank];
  assign act_withdraw = act_q.valid & ~act_issue
      & (bank_open[act_q.bank] | ref_block[act_q.bank] | ~act_soon[act_q.bank] | act_blocked);

  always_comb begin
    act_d = act_q;
    if ((!act_q.valid || act_issue || act_withdraw) && bypass_act) begin
      act_d.valid = 1'b1;
      act_d.yields = 1'b1;
      act_d.bank = rd_bank;
      act_d.row = rd_row;
    end
    if ((!act_q.valid || act_issue || act_withdraw) && !bypass_act) act_d = act_pick;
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
  assign pre_blocked = pre_q.yields & aged_bank_q[pre_q.bank];
  assign pre_withdraw = pre_q.valid & ~pre_issue
      & (~bank_open[pre_q.bank] | ref_block[pre_q.bank] | pre_column_bank | pre_blocked
         | (~pre_fresh_q & (keep_bank_q[pre_q.bank] | ~pre_need_q[pre_q.bank])));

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

  // read and write mode, where waiting counts only requests whose chain lets them issue
  logic aged_write_older;
  logic mode_write_d;
  logic hold_d;
  logic hold_start;
  logic hold_target_done;
  logic hold_target_blocked;
  logic wdb_high;
  logic write_trigger;
  logic read_trigger;

  assign wdb_high = wdb_count >= rcfg.sched.wdb_high;
  assign aged_write_older = wrq_aged_win;
  assign write_trigger = wrq_chain_free & ~rdq_aged_any
      & ((wr_count_q >= rcfg.sched.wr_high) | wdb_high | ~rdq_chain_free | wrq_aged_any);
  assign read_trigger = rdq_chain_free & ~wrq_aged_any
      & (rdq_aged_any | ~wrq_chain_free | ((wr_count_q <= rcfg.sched.wr_low) & ~wdb_high));
  assign hold_start = ~hold_q & rdq_aged_any & wrq_aged_any;
  assign hold_target_blocked = ~hold_done_q
      & (hold_write_q ? wrq_blocked[hold_index_q] : rdq_blocked[hold_index_q]);
  assign hold_target_done = hold_done_q
      | (last_done & (last_write_q == hold_write_q) & (last_index_q == hold_index_q));

  always_comb begin
    mode_write_d = mode_write_q;
    hold_d = hold_q;
    if (hold_q) begin
      // a target that has come to be blocked in its bank gives the hold up
      if ((hold_done_q && batch_q >= 3'(MIN_BATCH)) || hold_target_blocked
          || (mode_write_q ? ~wrq_chain_free : ~rdq_chain_free)) begin
        hold_d = 1'b0;
      end
    end else if (hold_start) begin
      mode_write_d = aged_write_older;
      hold_d = 1'b1;
    end else if (!mode_write_q) begin
      if (write_trigger) mode_write_d = 1'b1;
    end else begin
      if (read_trigger) mode_write_d = 1'b0;
    end
  end

  // banks with a line still to finish, as they stand after this cycle
  logic [NB-1:0] bank_queued_d;

  always_comb begin
    bank_queued_d = rdq_queued_part | wrq_queued_part;
    if (col_q.valid && !(col_fire && col_q.completes)) bank_queued_d[col_q.bank] = 1'b1;
    if (rd_insert) bank_queued_d[rd_bank] = 1'b1;
    if (wr_fire) bank_queued_d[wr_bank] = 1'b1;
  end

  // counts and ready
  logic [QUEUE_COUNT_WIDTH-1:0] rd_count_d;
  logic [QUEUE_COUNT_WIDTH-1:0] wr_count_d;

  always_comb begin
    rd_count_d = rd_count_q;
    wr_count_d = wr_count_q;
    if (rd_insert) rd_count_d = rd_count_d + 1'b1;
    if (wr_fire) wr_count_d = wr_count_d + 1'b1;
    if (last_done && !last_write_q) rd_count_d = rd_count_d - 1'b1;
    if (last_done && last_write_q) wr_count_d = wr_count_d - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_q <= '0;
      act_q <= '0;
      pre_q <= '0;
      pre_fresh_q <= 1'b0;
      inserted_last_q <= 1'b0;
      stg_load_q <= '0;
      rd_count_q <= '0;
      wr_count_q <= '0;
      rd_ready_q <= 1'b0;
      wr_ready_q <= 1'b0;
      last_valid_q <= 1'b0;
      last_write_q <= 1'b0;
      last_index_q <= '0;
      last_atom_q <= 1'b0;
      last_rmw_q <= 1'b0;
      last_completes_q <= 1'b0;
      mode_write_q <= 1'b0;
      hold_q <= 1'b0;
      hold_write_q <= 1'b0;
      hold_index_q <= '0;
      hold_done_q <= 1'b0;
      batch_q <= '0;
      keep_bank_q <= '0;
      aged_bank_q <= '0;
      pre_need_q <= '0;
      bank_queued_q <= '0;
    end else begin
      col_q <= col_d;
      act_q <= act_d;
      pre_q <= pre_d;
      inserted_last_q <= rd_insert | wr_fire;
      pre_fresh_q <= bypass_pre & (~pre_q.valid | pre_issue | pre_withdraw);
      rd_count_q <= rd_count_d;
      wr_count_q <= wr_count_d;
      rd_ready_q <= rd_count_d < QUEUE_FULL;
      wr_ready_q <= wr_count_d < QUEUE_FULL;
      last_valid_q <= col_fire;
      last_write_q <= col_q.write;
      last_index_q <= col_q.index;
      last_atom_q <= col_q.atom;
      last_rmw_q <= col_q.rmw;
      last_completes_q <= col_q.completes;
      mode_write_q <= mode_write_d;
      hold_q <= hold_d;
      keep_bank_q <= keep_bank;
      aged_bank_q <= aged_bank;
      pre_need_q <= pre_need_bank;
      bank_queued_q <= bank_queued_d;

      if (hold_start) begin
        hold_write_q <= aged_write_older;
        hold_index_q <= aged_write_older ? wrq_aged_index : rdq_aged_index;
        hold_done_q <= 1'b0;
        batch_q <= '0;
      end else if (hold_q) begin
        hold_done_q <= hold_target_done;
        if (col_fire && batch_q != 3'(MIN_BATCH)) batch_q <= batch_q + 1'b1;
      end

      stg_load_q.valid <= stage_load;
      if (stage_load) begin
        stg_load_q.stage <= stage_pick;
        stg_load_q.wdb   <= stg_slot;
        stg_load_q.atoms <= stg_atoms;
        stg_load_q.merge <= stage_merge;
        stg_load_q.bank  <= MAX_BANK_WIDTH'(stg_bank);
        stg_load_q.row   <= MAX_ROW_WIDTH'(stg_row);
        stg_load_q.col   <= stg_col;
      end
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

  assign stg_load = stg_load_q;
  assign bank_queued = bank_queued_q;
  assign rd_req_ready = rd_ready_q;
  assign wr_req_ready = wr_ready_q;
  assign idle = rdq_empty & wrq_empty & ~col_q.valid & ~act_q.valid & ~pre_q.valid;

`ifndef SYNTHESIS
  // the reset only disables these checks
  // verilator lint_off SYNCASYNCNET
  rd_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rd_insert |-> rd_count_q < QUEUE_FULL);

  wr_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> wr_count_q < QUEUE_FULL);

  one_predecessor :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rdq_match[0], wrq_match[0]}
  ) && $onehot0(
      {rdq_match[1], wrq_match[1]}
  ));

  forward_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fwd.valid |-> fwd_ready && rd_req_valid);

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

  one_winner_per_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rdq_col_any && wrq_col_any) && !(rdq_act_any && wrq_act_any)
        && !(rdq_pre_any && wrq_pre_any) && !(rdq_aged_win && wrq_aged_win));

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

  precharge_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    pre_q.valid && !pre_issue && bank_open[pre_q.bank] && !ref_block[pre_q.bank]
        && !pre_column_bank && !pre_blocked
        && (pre_fresh_q || (!keep_bank_q[pre_q.bank] && pre_need_q[pre_q.bank]))
        |=> pre_q == $past(
      pre_q
  ));

  stage_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) stg_load.valid |-> stg_idle[stg_load.stage]);

  stage_not_reloaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    stg_load.valid ##1 stg_load.valid |-> stg_load.stage != $past(
      stg_load.stage
  ));

  write_needs_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_issue && col_q.write && !col_q.rmw |-> stg_ready[col_q.stage]);

  counts_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_count_q == '0) == rdq_empty && (wr_count_q == '0) == wrq_empty);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
