module thb_sched_insert
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT,
    localparam int unsigned NB = CFG.NUM_BANKS,
    localparam int unsigned QD = CFG.QUEUE_DEPTH,
    localparam int unsigned RW = CFG.ROW_WIDTH,
    localparam int unsigned BW = $clog2(NB),
    localparam int unsigned QW = $clog2(QD)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     rd_req_valid,
    output logic                                     rd_req_ready,
    input  logic                                     wr_req_valid,
    output logic                                     wr_req_ready,
    input  logic     [               BW-1:0]         rd_bank,
    input  logic     [               RW-1:0]         rd_row,
    input  logic     [   LINE_COL_WIDTH-1:0]         rd_col,
    input  logic     [   ATOMS_PER_LINE-1:0]         rd_atoms,
    input  logic     [    ROB_IDX_WIDTH-1:0]         rd_rob,
    input  logic     [               BW-1:0]         wr_bank,
    input  logic     [               RW-1:0]         wr_row,
    input  logic     [   LINE_COL_WIDTH-1:0]         wr_col,
    output thb_fwd_t                                 fwd,
    input  logic                                     fwd_ready,
    input  logic     [               QW-1:0]         rd_alloc,
    input  logic     [                  1:0][QD-1:0] rdq_match,
    input  logic     [                  1:0][QD-1:0] wrq_match,
    input  logic     [   ATOMS_PER_LINE-1:0]         wrq_match_full,
    input  logic     [    WDB_IDX_WIDTH-1:0]         wrq_match_slot,
    input  logic                                     act_fire,
    input  logic     [               BW-1:0]         act_bank,
    input  logic     [               RW-1:0]         act_row,
    input  logic     [               NB-1:0][RW-1:0] bank_row,
    input  logic                                     last_done,
    input  logic                                     last_write,
    output logic                                     rd_insert,
    output logic                                     wr_insert,
    output logic                                     same_line,
    output logic                                     rd_pred_valid,
    output logic                                     rd_pred_write,
    output logic     [               QW-1:0]         rd_pred_index,
    output logic                                     wr_pred_valid,
    output logic                                     wr_pred_write,
    output logic     [               QW-1:0]         wr_pred_index,
    output logic     [               QD-1:0]         rdq_clear_tail,
    output logic     [               QD-1:0]         wrq_clear_tail,
    output logic                                     rd_row_hit,
    output logic                                     wr_row_hit,
    output logic     [QUEUE_COUNT_WIDTH-1:0]         rd_count,
    output logic     [QUEUE_COUNT_WIDTH-1:0]         wr_count
);

  localparam logic [QUEUE_COUNT_WIDTH-1:0] QUEUE_FULL = QUEUE_COUNT_WIDTH'(QD);

  logic [QUEUE_COUNT_WIDTH-1:0] rd_count_q;
  logic [QUEUE_COUNT_WIDTH-1:0] wr_count_q;
  logic                         rd_ready_q;
  logic                         wr_ready_q;

  function automatic logic [QW-1:0] encode(input logic [QD-1:0] onehot);
    logic [QW-1:0] index;
    index = '0;
    for (int e = 0; e < QD; e++) begin
      if (onehot[e]) index = index | QW'(e);
    end
    return index;
  endfunction

  // predecessor and forward
  logic rd_fire;
  logic forward;

  assign rd_fire = rd_req_valid & rd_ready_q;
  assign wr_insert = wr_req_valid & wr_ready_q;

  assign rd_pred_valid = |rdq_match[0] | |wrq_match[0];
  assign rd_pred_write = |wrq_match[0];
  assign rd_pred_index = encode(rdq_match[0] | wrq_match[0]);

  assign forward = rd_fire & rd_pred_write & fwd_ready & ((wrq_match_full & rd_atoms) == rd_atoms);
  assign rd_insert = rd_fire & ~forward;

  // the read is older than a write of its line that arrives in the same cycle
  assign same_line = rd_insert & wr_insert & (rd_bank == wr_bank) & (rd_row == wr_row)
      & (rd_col == wr_col);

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

  assign rdq_clear_tail = (rd_insert ? rdq_match[0] : '0) | (wr_insert ? rdq_match[1] : '0);
  assign wrq_clear_tail = (rd_insert ? wrq_match[0] : '0) | (wr_insert ? wrq_match[1] : '0);

  // row hit as the bank will be after this cycle's activate
  always_comb begin
    if (act_fire && act_bank == rd_bank) rd_row_hit = (act_row == rd_row);
    else rd_row_hit = (bank_row[rd_bank] == rd_row);
    if (act_fire && act_bank == wr_bank) wr_row_hit = (act_row == wr_row);
    else wr_row_hit = (bank_row[wr_bank] == wr_row);
  end

  assign fwd.valid = forward;
  assign fwd.rob   = rd_rob;
  assign fwd.wdb   = wrq_match_slot;

  // counts and ready
  logic [QUEUE_COUNT_WIDTH-1:0] rd_count_d;
  logic [QUEUE_COUNT_WIDTH-1:0] wr_count_d;

  always_comb begin
    rd_count_d = rd_count_q;
    wr_count_d = wr_count_q;
    if (rd_insert) rd_count_d = rd_count_d + 1'b1;
    if (wr_insert) wr_count_d = wr_count_d + 1'b1;
    if (last_done && !last_write) rd_count_d = rd_count_d - 1'b1;
    if (last_done && last_write) wr_count_d = wr_count_d - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_count_q <= '0;
      wr_count_q <= '0;
      rd_ready_q <= 1'b0;
      wr_ready_q <= 1'b0;
    end else begin
      rd_count_q <= rd_count_d;
      wr_count_q <= wr_count_d;
      rd_ready_q <= rd_count_d < QUEUE_FULL;
      wr_ready_q <= wr_count_d < QUEUE_FULL;
    end
  end

  assign rd_req_ready = rd_ready_q;
  assign wr_req_ready = wr_ready_q;
  assign rd_count = rd_count_q;
  assign wr_count = wr_count_q;

`ifndef SYNTHESIS
  // the reset only disables these checks
  // verilator lint_off SYNCASYNCNET
  rd_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rd_insert |-> rd_count_q < QUEUE_FULL);

  wr_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wr_insert |-> wr_count_q < QUEUE_FULL);

  one_predecessor :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rdq_match[0], wrq_match[0]}
  ) && $onehot0(
      {rdq_match[1], wrq_match[1]}
  ));

  forward_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fwd.valid |-> fwd_ready && rd_req_valid);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
