module thb_timing
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  thb_rcfg_t                                                rcfg,
    input  thb_row_cand_t [NUM_ROW_CAND-1:0]                         row_cand,
    input  thb_col_cand_t [NUM_COL_CAND-1:0]                         col_cand,
    output logic          [NUM_ROW_CAND-1:0][NUM_SLOTS-1:0]          row_ok,
    output logic          [NUM_COL_CAND-1:0][NUM_SLOTS-1:0]          col_ok,
    output logic          [NUM_CAND-1:0][NUM_CAND-1:0]               pair_cross,
    output logic          [NUM_ROW_CAND-1:0][NUM_COL_CAND-1:0]       pair_same,
    input  thb_row_slot_t [NUM_SLOTS-1:0]                            issue_row,
    input  thb_col_slot_t [NUM_SLOTS-1:0]                            issue_col,
    output logic          [NUM_PC-1:0][CFG.NUM_BANKS-1:0]            bank_open,
    output logic          [NUM_PC-1:0][CFG.NUM_BANKS-1:0][CFG.ROW_WIDTH-1:0] bank_row,
    output logic          [NUM_PC-1:0][CFG.NUM_BANKS-1:0]            act_soon
);

endmodule
