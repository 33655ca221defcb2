module thb_regs
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT,
    parameter type apb_req_t = thb_apb_req_t,
    parameter type apb_rsp_t = thb_apb_rsp_t
) (
    input  logic          clk,
    input  logic          rst_n,
    input  apb_req_t      apb_req,
    output apb_rsp_t      apb_rsp,
    output thb_rcfg_t     rcfg,
    output logic          init_done,
    output logic          dram_rst_n,
    output logic          init_cke,
    input  logic          phy_ready,
    output thb_row_cand_t init_row,
    output thb_col_cand_t init_col,
    input  logic          init_row_issue,
    input  logic          init_col_issue,
    input  thb_ref_stat_t ref_stat,
    input  thb_err_log_t  err_log,
    input  thb_irq_t      ecc_irq,
    input  thb_irq_t      ref_irq,
    output logic          irq
);

endmodule
