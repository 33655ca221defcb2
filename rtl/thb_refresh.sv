module thb_refresh
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  thb_rcfg_t                                rcfg,
    input  logic                                     init_done,
    input  logic          [TEMP_WIDTH-1:0]           temp,
    input  logic                                     cattrip,
    input  logic          [NUM_PC-1:0][CFG.NUM_BANKS-1:0] bank_open,
    input  logic                                     fe_idle,
    input  logic          [NUM_PC-1:0]               sched_idle,
    input  logic                                     dp_idle,
    output logic          [NUM_PC-1:0][CFG.NUM_BANKS-1:0] ref_block,
    output thb_row_cand_t                            maint_cand,
    input  logic                                     maint_issue,
    output thb_ref_stat_t                            stat,
    output thb_irq_t                                 irq_event
);

endmodule
