// The scan engine with the state that the harness's invariants read brought out.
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

  logic                     idle;
  logic                     buffer_start;
  logic [WDR_LEN_WIDTH-1:0] buffer_length;
  logic                     buffer_shift;
  logic                     buffer_shift_in;

  thb_lane_scan u_scan (
      .clk            (clk),
      .rst_n          (rst_n),
      .rcfg           (rcfg),
      .run            (run),
      .scan_req       (scan_req),
      .scan_rsp       (scan_rsp),
      .idle           (idle),
      .buffer_start   (buffer_start),
      .buffer_length  (buffer_length),
      .buffer_shift   (buffer_shift),
      .buffer_shift_in(buffer_shift_in),
      .buffer_first   (buffer_first),
      .wsp            (wsp),
      .wso            (wso)
  );

  assign pending = u_scan.pending;
  assign queued_kind = u_scan.queued_kind;
  assign queued_capture = u_scan.queued_capture;
  assign queued_update = u_scan.queued_update;
  assign queued_length = u_scan.queued_length;
  assign queued_wait = u_scan.queued_wait;
  assign kind = u_scan.kind;
  assign update = u_scan.update;
  assign cycle = u_scan.cycle;
  assign count = u_scan.count;
  assign finished = u_scan.finished;
  assign running = u_scan.running;
  assign half_count = u_scan.half_count;

endmodule
