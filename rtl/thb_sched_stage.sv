module thb_sched_stage
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT,
    localparam int unsigned NB = CFG.NUM_BANKS,
    localparam int unsigned QD = CFG.QUEUE_DEPTH,
    localparam int unsigned RW = CFG.ROW_WIDTH,
    localparam int unsigned BW = $clog2(NB),
    localparam int unsigned QW = $clog2(QD)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                ecc_enable,
    input  logic                                pick_valid,
    input  logic          [             QW-1:0] pick_index,
    input  logic          [             BW-1:0] pick_bank,
    input  logic          [             RW-1:0] pick_row,
    input  logic          [ LINE_COL_WIDTH-1:0] pick_col,
    input  logic          [ ATOMS_PER_LINE-1:0] pick_atoms,
    input  logic          [ ATOMS_PER_LINE-1:0] pick_full,
    input  logic          [  WDB_IDX_WIDTH-1:0] pick_slot,
    input  logic          [  STAGES_PER_PC-1:0] stg_idle,
    output logic                                load_valid,
    output logic          [             QW-1:0] load_index,
    output logic          [STAGE_IDX_WIDTH-1:0] load_stage,
    output logic          [ ATOMS_PER_LINE-1:0] load_merge,
    output thb_stg_load_t                       stg_load
);

  thb_stg_load_t stg_load_q;

  // lowest idle register, skipping the one loaded last cycle since its idle flag is not down yet
  logic          stage_free;

  always_comb begin
    stage_free = 1'b0;
    load_stage = '0;
    for (int k = STAGES_PER_PC - 1; k >= 0; k--) begin
      if (stg_idle[k] && !(stg_load_q.valid && stg_load_q.stage == STAGE_IDX_WIDTH'(k))) begin
        stage_free = 1'b1;
        load_stage = STAGE_IDX_WIDTH'(k);
      end
    end
  end

  assign load_valid = pick_valid & stage_free;
  assign load_index = pick_index;
  assign load_merge = ecc_enable ? (pick_atoms & ~pick_full) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_load_q <= '0;
    end else begin
      stg_load_q.valid <= load_valid;
      if (load_valid) begin
        stg_load_q.stage <= load_stage;
        stg_load_q.wdb   <= pick_slot;
        stg_load_q.atoms <= pick_atoms;
        stg_load_q.merge <= load_merge;
        stg_load_q.bank  <= MAX_BANK_WIDTH'(pick_bank);
        stg_load_q.row   <= MAX_ROW_WIDTH'(pick_row);
        stg_load_q.col   <= pick_col;
      end
    end
  end

  assign stg_load = stg_load_q;

`ifndef SYNTHESIS
  // the reset only disables these checks
  // verilator lint_off SYNCASYNCNET
  stage_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) stg_load.valid |-> stg_idle[stg_load.stage]);

  stage_not_reloaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    stg_load.valid ##1 stg_load.valid |-> stg_load.stage != $past(
      stg_load.stage
  ));

  merge_only_with_ecc :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_valid |-> (load_merge & ~pick_atoms) == '0 && (ecc_enable || load_merge == '0));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
