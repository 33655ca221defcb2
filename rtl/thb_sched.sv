module thb_sched
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT,
    parameter int unsigned PC = 0,
    parameter type rd_req_t = thb_rd_req_t,
    parameter type wr_req_t = thb_wr_req_t
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  thb_rcfg_t                                       rcfg,
    input  rd_req_t                                         rd_req,
    input  logic                                            rd_req_valid,
    output logic                                            rd_req_ready,
    input  wr_req_t                                         wr_req,
    input  logic                                            wr_req_valid,
    output logic                                            wr_req_ready,
    output thb_fwd_t                                        fwd,
    input  logic                                            fwd_ready,
    input  logic          [WDB_COUNT_WIDTH-1:0]             wdb_count,
    input  logic          [CFG.NUM_BANKS-1:0]               bank_open,
    input  logic          [CFG.NUM_BANKS-1:0][CFG.ROW_WIDTH-1:0] bank_row,
    input  logic          [CFG.NUM_BANKS-1:0]               act_soon,
    input  logic          [CFG.NUM_BANKS-1:0]               ref_block,
    output thb_row_cand_t                                   act_cand,
    output thb_row_cand_t                                   pre_cand,
    output thb_col_cand_t                                   col_cand,
    input  logic                                            act_issue,
    input  logic                                            pre_issue,
    input  logic                                            col_issue,
    output thb_stg_load_t                                   stg_load,
    input  logic          [STAGES_PER_PC-1:0]               stg_idle,
    input  logic          [STAGES_PER_PC-1:0]               stg_ready,
    output logic                                            idle
);

endmodule
