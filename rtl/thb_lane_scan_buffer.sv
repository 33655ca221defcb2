module thb_lane_scan_buffer
  import thb_lane_pkg::*;
#(
    parameter thb_lane_cfg_t CFG = THB_LANE_CFG_DEFAULT
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 start,
    input  logic [      WDR_LEN_WIDTH-1:0]                       length,
    input  logic                                                 shift,
    input  logic                                                 shift_in,
    output logic                                                 first,
    input  logic [            LOADERS-1:0]                       load,
    input  logic [            LOADERS-1:0][CFG.MAX_WDR_BITS-1:0] load_data,
    output logic [   CFG.MAX_WDR_BITS-1:0]                       data,
    input  logic                                                 window_write,
    input  logic [ WINDOW_INDEX_WIDTH-1:0]                       window_index,
    input  logic [LANE_APB_DATA_WIDTH-1:0]                       window_wdata,
    output logic [LANE_APB_DATA_WIDTH-1:0]                       window_rdata
);

endmodule
