module thb_lane_arm_formal
  import thb_lane_pkg::*;
(
    input logic                                     clk,
    input logic                                     psel,
    input logic                                     penable,
    input logic                                     pwrite,
    input logic                  [            11:0] paddr,
    input logic                  [            31:0] pwdata,
    input thb_lane_status_t                         status,
    input logic                                     command_done,
    input thb_lane_err_t         [MAX_CHANNELS-1:0] err_set,
    input logic                  [MAX_CHANNELS-1:0] training_active,
    input thb_lane_group_state_t                    group_state,
    input logic                  [  CODE_WIDTH-1:0] group_code,
    input logic                                     read_valid,
    input thb_lane_result_t                         read_result,
    input logic                  [            31:0] window_rdata
);

  // reset in the first cycle
  logic rst_n;

  initial rst_n = 1'b0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // APB master within the protocol
  thb_lane_apb_req_t apb_req;
  thb_lane_apb_req_t apb_req_prev;
  thb_lane_apb_rsp_t apb_rsp;
  logic              in_access;

  always_comb begin
    apb_req = '0;
    apb_req.psel = psel;
    apb_req.penable = penable;
    apb_req.pwrite = pwrite;
    apb_req.paddr = paddr;
    apb_req.pwdata = pwdata;
  end

  always @(posedge clk) begin
    apb_req_prev <= apb_req;
    in_access <= rst_n && psel && !(penable && apb_rsp.pready);
  end

  always_comb begin
    if (!rst_n) begin
      assume (!psel);
    end
    if (penable) begin
      assume (psel);
    end
    // setup then access, held until PREADY
    if (in_access) begin
      assume (psel && penable);
      assume (pwrite == apb_req_prev.pwrite && paddr == apb_req_prev.paddr
          && pwdata == apb_req_prev.pwdata);
    end else if (psel) begin
      assume (!penable);
    end
  end

  // register file at formal size, with the rest of the sequencer free
  thb_lane_rcfg_t rcfg;
  thb_lane_cmd_t  cmd;
  logic           armed;

  thb_lane_arm_probe u_probe (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_req        (apb_req),
      .apb_rsp        (apb_rsp),
      .status         (status),
      .command_done   (command_done),
      .err_set        (err_set),
      .training_active(training_active),
      .group_state    (group_state),
      .group_code     (group_code),
      .read_valid     (read_valid),
      .read_result    (read_result),
      .window_rdata   (window_rdata),
      .rcfg           (rcfg),
      .cmd            (cmd),
      .armed          (armed)
  );

  // The scan rules of the monitor need the engines, so no scan op is offered here.
  thb_lane_arm_monitor u_arm_monitor (
      .clk         (clk),
      .rst_n       (rst_n),
      .apb_req     (apb_req),
      .apb_rsp     (apb_rsp),
      .rcfg        (rcfg),
      .cmd         (cmd),
      .command_done(command_done),
      .scan_req    ('0),
      .scan_rsp    ('0)
  );

  // STATUS.ARMED follows the key, which the induction step needs
  always_comb begin
    if (rst_n) begin
      arm_status : assert (armed == u_arm_monitor.key_last);
    end
  end

endmodule
