module thb_sched_queues
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT,
    localparam int unsigned NB = CFG.NUM_BANKS,
    localparam int unsigned QD = CFG.QUEUE_DEPTH,
    localparam int unsigned RW = CFG.ROW_WIDTH,
    localparam int unsigned BW = $clog2(NB),
    localparam int unsigned QW = $clog2(QD),
    localparam int unsigned SW = ROB_IDX_WIDTH
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic [      AGE_WIDTH-1:0]         age_cap,
    input  logic                               mode_write,
    input  logic                               rd_insert,
    input  logic [             BW-1:0]         rd_bank,
    input  logic [             RW-1:0]         rd_row,
    input  logic [ LINE_COL_WIDTH-1:0]         rd_col,
    input  logic [ ATOMS_PER_LINE-1:0]         rd_atoms,
    input  logic [             SW-1:0]         rd_rob,
    input  logic                               rd_pred_valid,
    input  logic                               rd_pred_write,
    input  logic [             QW-1:0]         rd_pred_index,
    input  logic                               rd_row_hit,
    input  logic                               same_line,
    input  logic                               wr_insert,
    input  logic [             BW-1:0]         wr_bank,
    input  logic [             RW-1:0]         wr_row,
    input  logic [ LINE_COL_WIDTH-1:0]         wr_col,
    input  logic [ ATOMS_PER_LINE-1:0]         wr_atoms,
    input  logic [ ATOMS_PER_LINE-1:0]         wr_full,
    input  logic [  WDB_IDX_WIDTH-1:0]         wr_wdb,
    input  logic                               wr_pred_valid,
    input  logic                               wr_pred_write,
    input  logic [             QW-1:0]         wr_pred_index,
    input  logic                               wr_row_hit,
    output logic [             QW-1:0]         rd_alloc,
    output logic [                1:0][QD-1:0] rdq_match,
    output logic [                1:0][QD-1:0] wrq_match,
    output logic [ ATOMS_PER_LINE-1:0]         wrq_match_full,
    output logic [  WDB_IDX_WIDTH-1:0]         wrq_match_slot,
    input  logic [             QD-1:0]         rdq_clear_tail,
    input  logic [             QD-1:0]         wrq_clear_tail,
    input  logic                               last_valid,
    input  logic                               last_write,
    input  logic [             QW-1:0]         last_index,
    input  logic                               last_atom,
    input  logic                               last_rmw,
    input  logic                               last_done,
    input  logic                               act_fire,
    input  logic [             BW-1:0]         act_bank,
    input  logic [             RW-1:0]         act_row,
    input  logic                               col_valid,
    input  logic                               col_write,
    input  logic [             QW-1:0]         col_index,
    input  logic [             BW-1:0]         col_bank,
    input  logic                               col_finish,
    input  logic [             NB-1:0]         col_bank_block,
    input  logic [             NB-1:0]         act_bank_block,
    input  logic [             NB-1:0]         pre_bank_block,
    input  logic                               stage_load,
    input  logic [             QW-1:0]         stage_index,
    input  logic [STAGE_IDX_WIDTH-1:0]         stage_pick,
    input  logic [ ATOMS_PER_LINE-1:0]         stage_merge,
    input  logic [             NB-1:0]         bank_open,
    input  logic [             NB-1:0]         act_soon,
    input  logic [             NB-1:0]         ref_block,
    input  logic [  STAGES_PER_PC-1:0]         stg_ready,
    output logic [             NB-1:0]         bank_keep,
    output logic [             NB-1:0]         bank_aged,
    output logic [             NB-1:0]         bank_pre_need,
    output logic [             NB-1:0]         bank_queued,
    output logic                               rdq_col_any,
    output logic [             QW-1:0]         rdq_col_index,
    output logic [             BW-1:0]         rdq_col_bank,
    output logic [             RW-1:0]         rdq_col_row,
    output logic [ LINE_COL_WIDTH-1:0]         rdq_col_col,
    output logic [ ATOMS_PER_LINE-1:0]         rdq_col_left,
    output logic [             SW-1:0]         rdq_col_slot,
    output logic                               rdq_col_precharge_ok,
    output logic                               rdq_col_yields,
    output logic                               wrq_col_any,
    output logic [             QW-1:0]         wrq_col_index,
    output logic [             BW-1:0]         wrq_col_bank,
    output logic [             RW-1:0]         wrq_col_row,
    output logic [ LINE_COL_WIDTH-1:0]         wrq_col_col,
    output logic [ ATOMS_PER_LINE-1:0]         wrq_col_left,
    output logic [ ATOMS_PER_LINE-1:0]         wrq_col_rmw,
    output logic [  WDB_IDX_WIDTH-1:0]         wrq_col_slot,
    output logic [STAGE_IDX_WIDTH-1:0]         wrq_col_stage,
    output logic                               wrq_col_precharge_ok,
    output logic                               wrq_col_yields,
    output logic                               rdq_act_any,
    output logic                               rdq_act_yields,
    output logic [             BW-1:0]         rdq_act_bank,
    output logic [             RW-1:0]         rdq_act_row,
    output logic                               wrq_act_any,
    output logic                               wrq_act_yields,
    output logic [             BW-1:0]         wrq_act_bank,
    output logic [             RW-1:0]         wrq_act_row,
    output logic                               rdq_pre_any,
    output logic                               rdq_pre_yields,
    output logic [             BW-1:0]         rdq_pre_bank,
    output logic                               wrq_pre_any,
    output logic                               wrq_pre_yields,
    output logic [             BW-1:0]         wrq_pre_bank,
    output logic                               stg_any,
    output logic [             QW-1:0]         stg_index,
    output logic [             BW-1:0]         stg_bank,
    output logic [             RW-1:0]         stg_row,
    output logic [ LINE_COL_WIDTH-1:0]         stg_col,
    output logic [ ATOMS_PER_LINE-1:0]         stg_atoms,
    output logic [ ATOMS_PER_LINE-1:0]         stg_full,
    output logic [  WDB_IDX_WIDTH-1:0]         stg_slot,
    output logic                               rdq_aged_any,
    output logic [             QW-1:0]         rdq_aged_index,
    output logic                               wrq_aged_any,
    output logic [             QW-1:0]         wrq_aged_index,
    output logic                               wrq_aged_win,
    output logic [             QD-1:0]         rdq_blocked,
    output logic [             QD-1:0]         wrq_blocked,
    output logic                               rdq_chain_free,
    output logic                               wrq_chain_free,
    output logic                               rdq_empty,
    output logic                               wrq_empty
);

  // per-bank parts from each queue
  logic [             NB-1:0]         rdq_hit_part;
  logic [             NB-1:0]         wrq_hit_part;
  logic [             NB-1:0]         rdq_two_part;
  logic [             NB-1:0]         wrq_two_part;
  logic [             NB-1:0]         rdq_keep_part;
  logic [             NB-1:0]         wrq_keep_part;
  logic [             NB-1:0]         rdq_aged_part;
  logic [             NB-1:0]         wrq_aged_part;
  logic [             NB-1:0]         rdq_need_part;
  logic [             NB-1:0]         wrq_need_part;
  logic [             NB-1:0]         rdq_queued_part;
  logic [             NB-1:0]         wrq_queued_part;
  logic [             NB-1:0]         keep_bank;
  logic [             NB-1:0]         two_hit_bank;
  logic [             NB-1:0]         aged_bank;
  logic [             NB-1:0]         pre_need_bank;
  logic                               rdq_aged_win;

  // registered bank summaries
  logic [             NB-1:0]         keep_bank_q;
  logic [             NB-1:0]         aged_bank_q;
  logic [             NB-1:0]         pre_need_q;
  logic [             NB-1:0]         bank_queued_q;

  // order across the two queues
  logic [             QD-1:0]         rdq_live;
  logic [             QD-1:0]         wrq_live;
  logic [             QD-1:0][BW-1:0] rdq_bank;
  logic [             QD-1:0][BW-1:0] wrq_bank;
  logic [             QD-1:0]         rdq_later;
  logic [             QD-1:0]         wrq_later;
  logic [             QD-1:0]         rdq_col_request;
  logic [             QD-1:0]         wrq_col_request;
  logic [             QD-1:0]         rdq_act_request;
  logic [             QD-1:0]         wrq_act_request;
  logic [             QD-1:0]         rdq_pre_request;
  logic [             QD-1:0]         wrq_pre_request;
  logic [             QD-1:0]         rdq_col_outside;
  logic [             QD-1:0]         wrq_col_outside;
  logic [             QD-1:0]         rdq_act_outside;
  logic [             QD-1:0]         wrq_act_outside;
  logic [             QD-1:0]         rdq_pre_outside;
  logic [             QD-1:0]         wrq_pre_outside;
  logic [             QD-1:0]         rdq_aged_request;
  logic [             QD-1:0]         wrq_aged_request;
  logic [             QD-1:0]         rdq_aged_outside;
  logic [             QD-1:0]         wrq_aged_outside;

  // queue outputs left open
  logic [             QW-1:0]         wr_alloc;
  logic [ ATOMS_PER_LINE-1:0]         rdq_match_full_unused;
  logic [             SW-1:0]         rdq_match_slot_unused;
  logic [ ATOMS_PER_LINE-1:0]         rdq_col_rmw_unused;
  logic [STAGE_IDX_WIDTH-1:0]         rdq_col_stage_unused;
  logic                               rdq_stg_any_unused;
  logic [             QW-1:0]         rdq_stg_index_unused;
  logic [             BW-1:0]         rdq_stg_bank_unused;
  logic [             RW-1:0]         rdq_stg_row_unused;
  logic [ LINE_COL_WIDTH-1:0]         rdq_stg_col_unused;
  logic [ ATOMS_PER_LINE-1:0]         rdq_stg_atoms_unused;
  logic [ ATOMS_PER_LINE-1:0]         rdq_stg_full_unused;
  logic [             SW-1:0]         rdq_stg_slot_unused;

  thb_sched_queue #(
      .CFG(CFG),
      .WRITE(1'b0),
      .SLOT_WIDTH(ROB_IDX_WIDTH)
  ) u_rdq (
      .clk             (clk),
      .rst_n           (rst_n),
      .age_cap         (age_cap),
      .mode_write      (mode_write),
      .ins_valid       (rd_insert),
      .ins_bank        (rd_bank),
      .ins_row         (rd_row),
      .ins_col         (rd_col),
      .ins_atoms       (rd_atoms),
      .ins_full        ('0),
      .ins_slot        (rd_rob),
      .ins_tail        (~same_line),
      .ins_pred_valid  (rd_pred_valid),
      .ins_pred_write  (rd_pred_write),
      .ins_pred_index  (rd_pred_index),
      .ins_row_hit     (rd_row_hit),
      .alloc_index     (rd_alloc),
      .cam_bank        ({wr_bank, rd_bank}),
      .cam_row         ({wr_row, rd_row}),
      .cam_col         ({wr_col, rd_col}),
      .cam_match       (rdq_match),
      .cam_full        (rdq_match_full_unused),
      .cam_slot        (rdq_match_slot_unused),
      .clear_tail      (rdq_clear_tail),
      .done_valid      (last_done),
      .done_write      (last_write),
      .done_index      (last_index),
      .issue_valid     (last_valid & ~last_write),
      .issue_index     (last_index),
      .issue_rmw       (last_rmw),
      .issue_atom      (last_atom),
      .act_valid       (act_fire),
      .act_bank        (act_bank),
      .act_row         (act_row),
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
      .col_excl_valid  (col_valid & ~col_write),
      .col_excl_index  (col_index),
      .last_valid      (last_valid & ~last_write),
      .last_index      (last_index),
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
      .age_cap         (age_cap),
      .mode_write      (mode_write),
      .ins_valid       (wr_insert),
      .ins_bank        (wr_bank),
      .ins_row         (wr_row),
      .ins_col         (wr_col),
      .ins_atoms       (wr_atoms),
      .ins_full        (wr_full),
      .ins_slot        (wr_wdb),
      .ins_tail        (1'b1),
      .ins_pred_valid  (wr_pred_valid),
      .ins_pred_write  (wr_pred_write),
      .ins_pred_index  (wr_pred_index),
      .ins_row_hit     (wr_row_hit),
      .alloc_index     (wr_alloc),
      .cam_bank        ({wr_bank, rd_bank}),
      .cam_row         ({wr_row, rd_row}),
      .cam_col         ({wr_col, rd_col}),
      .cam_match       (wrq_match),
      .cam_full        (wrq_match_full),
      .cam_slot        (wrq_match_slot),
      .clear_tail      (wrq_clear_tail),
      .done_valid      (last_done),
      .done_write      (last_write),
      .done_index      (last_index),
      .issue_valid     (last_valid & last_write),
      .issue_index     (last_index),
      .issue_rmw       (last_rmw),
      .issue_atom      (last_atom),
      .act_valid       (act_fire),
      .act_bank        (act_bank),
      .act_row         (act_row),
      .stage_valid     (stage_load),
      .stage_index     (stage_index),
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
      .col_excl_valid  (col_valid & col_write),
      .col_excl_index  (col_index),
      .last_valid      (last_valid & last_write),
      .last_index      (last_index),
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
      .wr_insert      (wr_insert),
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

  // per-bank summaries over both queues, registered before the ready stage uses them
  assign keep_bank = rdq_keep_part | wrq_keep_part;
  assign two_hit_bank = rdq_two_part | wrq_two_part | (rdq_hit_part & wrq_hit_part);
  assign aged_bank = rdq_aged_part | wrq_aged_part;
  assign pre_need_bank = rdq_need_part | wrq_need_part;

  // banks with a line still to finish, as they stand after this cycle
  logic [NB-1:0] bank_queued_d;

  always_comb begin
    bank_queued_d = rdq_queued_part | wrq_queued_part;
    if (col_valid && !col_finish) bank_queued_d[col_bank] = 1'b1;
    if (rd_insert) bank_queued_d[rd_bank] = 1'b1;
    if (wr_insert) bank_queued_d[wr_bank] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_bank_q <= '0;
      aged_bank_q <= '0;
      pre_need_q <= '0;
      bank_queued_q <= '0;
    end else begin
      keep_bank_q <= keep_bank;
      aged_bank_q <= aged_bank;
      pre_need_q <= pre_need_bank;
      bank_queued_q <= bank_queued_d;
    end
  end

  assign bank_keep = keep_bank_q;
  assign bank_aged = aged_bank_q;
  assign bank_pre_need = pre_need_q;
  assign bank_queued = bank_queued_q;

`ifndef SYNTHESIS
  // the reset only disables these checks
  // verilator lint_off SYNCASYNCNET
  one_winner_per_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rdq_col_any && wrq_col_any) && !(rdq_act_any && wrq_act_any)
        && !(rdq_pre_any && wrq_pre_any) && !(rdq_aged_win && wrq_aged_win));

  // every bank with a live entry outside the column candidate is reported
  queued_bank_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((rdq_queued_part | wrq_queued_part) & ~bank_queued_q) == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
