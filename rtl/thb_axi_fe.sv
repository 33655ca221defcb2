module thb_axi_fe
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT,
    parameter type axi_req_t = thb_axi_req_t,
    parameter type axi_rsp_t = thb_axi_rsp_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  axi_req_t                       axi_req,
    output axi_rsp_t                       axi_rsp,
    input  thb_rcfg_t                      rcfg,
    input  logic                           init_done,
    input  logic                           shutdown,
    output thb_rd_req_t                    rd_req,
    output logic        [NUM_PC-1:0]       rd_req_valid,
    input  logic        [NUM_PC-1:0]       rd_req_ready,
    output thb_wr_req_t                    wr_req,
    output logic        [NUM_PC-1:0]       wr_req_valid,
    input  logic        [NUM_PC-1:0]       wr_req_ready,
    input  thb_fwd_t    [NUM_PC-1:0]       fwd,
    output logic        [NUM_PC-1:0]       fwd_ready,
    output logic        [WDB_COUNT_WIDTH-1:0] wdb_count,
    input  logic                           wdb_rd_valid,
    input  logic        [WDB_IDX_WIDTH-1:0] wdb_rd_slot,
    output logic                           wdb_rd_ready,
    output logic                           wdb_rd_data_valid,
    output thb_wdb_line_t                  wdb_rd_data,
    input  logic                           wdb_release_valid,
    input  logic        [WDB_IDX_WIDTH-1:0] wdb_release_slot,
    input  thb_rd_line_t [NUM_PC-1:0]      rd_line,
    output logic                           idle
);

endmodule
