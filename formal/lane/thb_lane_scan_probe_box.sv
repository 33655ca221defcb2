// The ports of thb_lane_scan_probe, read with the harness while the engine behind it is read apart
// without its own assertions.
module thb_lane_scan_probe
  import thb_lane_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  thb_lane_rcfg_t                          rcfg,
    input  logic                                    run,
    input  thb_lane_scan_req_t                      scan_req,
    output thb_lane_scan_rsp_t                      scan_rsp,
    input  logic                                    buffer_first,
    output thb_lane_wsp_t                           wsp,
    input  logic                                    wso,
    output logic                                    pending,
    output thb_lane_scan_kind_e                     queued_kind,
    output logic                                    queued_capture,
    output logic                                    queued_update,
    output logic                [WDR_LEN_WIDTH-1:0] queued_length,
    output logic                [   WAIT_WIDTH-1:0] queued_wait,
    output thb_lane_scan_kind_e                     kind,
    output logic                                    update,
    output logic                [              2:0] cycle,
    output logic                [   WAIT_WIDTH-1:0] count,
    output logic                                    running,
    output logic                [   HALF_WIDTH-1:0] half_count,
    output logic                                    finished
);
endmodule
