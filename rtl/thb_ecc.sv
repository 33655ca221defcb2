module thb_ecc
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  thb_rcfg_t                                          rcfg,
    input  logic         [NUM_PC-1:0]                          dec_in_valid,
    input  thb_atom_t    [NUM_PC-1:0]                          dec_in,
    input  thb_dec_tag_t [NUM_PC-1:0]                          dec_in_tag,
    output logic         [NUM_PC-1:0]                          dec_out_valid,
    output thb_atom_t    [NUM_PC-1:0]                          dec_out,
    output thb_dec_tag_t [NUM_PC-1:0]                          dec_out_tag,
    output logic         [NUM_PC-1:0][CODEWORDS_PER_ATOM-1:0]  dec_out_ce,
    output logic         [NUM_PC-1:0][CODEWORDS_PER_ATOM-1:0]  dec_out_ue,
    input  logic         [NUM_PC-1:0][ATOM_WIDTH-1:0]          enc_data,
    input  logic         [NUM_PC-1:0][CODEWORDS_PER_ATOM-1:0]  enc_poison,
    output logic         [NUM_PC-1:0][ATOM_CHECK_WIDTH-1:0]    enc_check,
    input  thb_rmw_err_t [NUM_PC-1:0]                          rmw_err,
    input  logic         [NUM_PC-1:0]                          phy_err,
    input  logic         [NUM_PC-1:0]                          par_ca,
    input  logic         [NUM_PC-1:0]                          par_wd,
    input  logic         [NUM_PC-1:0]                          par_rd,
    output thb_err_log_t                                       log,
    output thb_irq_t                                           irq_event
);

endmodule
