module thb_lane_scan_formal
  import thb_lane_pkg::*;
(
    input logic                                    clk,
    input thb_lane_rcfg_t                          rcfg,
    input logic                                    run,
    input logic                                    request,
    input thb_lane_scan_kind_e                     kind,
    input logic                [WDR_LEN_WIDTH-1:0] length,
    input logic                                    capture,
    input logic                                    update,
    input logic                [   WAIT_WIDTH-1:0] wait_cycles,
    input logic                [ WIR_MAX_BITS-1:0] opcode,
    input logic                [CHANNEL_WIDTH-1:0] channel,
    input logic                                    buffer_first,
    input logic                                    wso
);

  // register and op sizes at formal size
  localparam int unsigned HALF_MAX = MIN_WRCK_HALF + 1;
  localparam int unsigned WIR_MAX = 4;
  localparam int unsigned LENGTH_MAX = 6;
  localparam int unsigned WAIT_MAX = 3;

  // reset in the first cycle
  logic rst_n;

  initial rst_n = 1'b0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // registers, held for the whole run
  thb_lane_rcfg_t rcfg_prev;
  logic           rcfg_held;

  initial rcfg_held = 1'b0;

  always @(posedge clk) begin
    rcfg_prev <= rcfg;
    rcfg_held <= 1'b1;
  end

  always_comb begin
    if (rcfg_held) begin
      assume (rcfg == rcfg_prev);
    end
    assume (rcfg.wrck_half >= HALF_WIDTH'(MIN_WRCK_HALF) && rcfg.wrck_half <= HALF_WIDTH'(HALF_MAX));
    assume (rcfg.wir_length >= 1 && rcfg.wir_length <= WIR_LEN_WIDTH'(WIR_MAX));
  end

  // engine under test
  thb_lane_scan_req_t                      scan_req;
  thb_lane_scan_rsp_t                      scan_rsp;
  thb_lane_wsp_t                           wsp;
  logic                                    pending;
  thb_lane_scan_kind_e                     queued_kind;
  logic                                    queued_capture;
  logic                                    queued_update;
  logic                [WDR_LEN_WIDTH-1:0] queued_length;
  logic                [   WAIT_WIDTH-1:0] queued_wait;
  thb_lane_scan_kind_e                     engine_kind;
  logic                                    engine_update;
  logic                [              2:0] cycle;
  logic                [   WAIT_WIDTH-1:0] count;
  logic                                    finished;
  logic                                    running;
  logic                [   HALF_WIDTH-1:0] half_count;

  always_comb begin
    scan_req             = '0;
    scan_req.valid       = request;
    scan_req.kind        = kind;
    scan_req.opcode      = opcode;
    scan_req.channel     = channel;
    scan_req.length      = length;
    scan_req.capture     = capture;
    scan_req.update      = update;
    scan_req.wait_cycles = wait_cycles;
  end

  // The engine is read apart, without its own assertions, so it takes its default build here.
  thb_lane_scan_probe u_probe (
      .clk           (clk),
      .rst_n         (rst_n),
      .rcfg          (rcfg),
      .run           (run),
      .scan_req      (scan_req),
      .scan_rsp      (scan_rsp),
      .buffer_first  (buffer_first),
      .wsp           (wsp),
      .wso           (wso),
      .pending       (pending),
      .queued_kind   (queued_kind),
      .queued_capture(queued_capture),
      .queued_update (queued_update),
      .queued_length (queued_length),
      .queued_wait   (queued_wait),
      .kind          (engine_kind),
      .update        (engine_update),
      .cycle         (cycle),
      .count         (count),
      .finished      (finished),
      .running       (running),
      .half_count    (half_count)
  );

  thb_lane_port_monitor #(
      .COUNT_WIDTH(4)
  ) u_port_monitor (
      .clk     (clk),
      .rst_n   (rst_n),
      .rcfg    (rcfg),
      .scan_req(scan_req),
      .scan_rsp(scan_rsp),
      .wsp     (wsp)
  );

  // requester: one op at a time, the next only after the done of the last
  logic op_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      op_open <= 1'b0;
    end else if (request && scan_rsp.ready) begin
      op_open <= 1'b1;
    end else if (scan_rsp.done) begin
      op_open <= 1'b0;
    end
  end

  always_comb begin
    if (!rst_n || op_open) begin
      assume (!request);
    end
    if (request) begin
      assume (length >= 1 && length <= WDR_LEN_WIDTH'(LENGTH_MAX));
      assume (wait_cycles >= 1 && wait_cycles <= WAIT_WIDTH'(WAIT_MAX));
    end
  end

  // Invariants of the engine against the monitor, which the induction step needs. They are
  // checked like the port rules.
  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] CAPTURE = 3'd1;
  localparam logic [2:0] SHIFT = 3'd2;
  localparam logic [2:0] UPDATE = 3'd3;
  localparam logic [2:0] RESET = 3'd4;
  localparam logic [2:0] WAIT = 3'd5;
  localparam logic [2:0] GAP = 3'd6;

  logic       in_op;
  logic       ended;
  logic       counted;
  logic [3:0] shifts_left;

  assign in_op = cycle != IDLE && cycle != GAP;
  assign ended = u_port_monitor.done_before_fall;
  assign counted = wsp.wrck && u_port_monitor.wrck_prev;
  assign shifts_left = u_port_monitor.op_shifts - u_port_monitor.shifts;

  always_comb begin
    if (rst_n) begin
      divider_range : assert (half_count < rcfg.wrck_half);
      divider_stopped : assert (running || !wsp.wrck && half_count == 0);
      divider_toggled : assert (!u_port_monitor.toggled || half_count == 0);
      divider_in_op : assert (!u_port_monitor.in_op || running || u_port_monitor.fell);
      divider_count :
      assert (!u_port_monitor.in_op || u_port_monitor.toggled
          || u_port_monitor.since_toggle + 1 == (HALF_WIDTH + 2)'(half_count));
      monitor_in_op : assert (cycle == IDLE || u_port_monitor.fell || u_port_monitor.in_op);
      closing_two :
      assert (u_port_monitor.closing_falls != 2 || in_op && finished
          || u_port_monitor.fell && cycle == GAP);
      closing_one :
      assert (u_port_monitor.closing_falls != 1 || cycle == GAP || u_port_monitor.fell);
      closing_none :
      assert (!u_port_monitor.in_op || u_port_monitor.closing_falls != 0
          || in_op && (!finished || scan_rsp.done));
      controls_follow_cycle :
      assert (wsp.capture_wr == (cycle == CAPTURE)
          && wsp.shift_wr == (cycle == SHIFT) && wsp.update_wr == (cycle == UPDATE)
          && wsp.select_wir == (engine_kind == SCAN_WIR && (cycle == SHIFT || cycle == UPDATE)));
      closing_range : assert (u_port_monitor.closing_falls <= 2);
      waiting_pending : assert (!pending || u_port_monitor.waiting);
      waiting_started :
      assert (!u_port_monitor.waiting || pending || u_port_monitor.fell && in_op
          && u_port_monitor.accept_age == 2 && u_port_monitor.closing_falls <= 1);
      cycle_known : assert (cycle <= GAP);
      wrstn_follows_cycle :
      assert (!u_port_monitor.wrstn_was_high || wsp.wrstn == (cycle != RESET));
      reset_count : assert (cycle != RESET || count < RESET_CYCLES);
      queued_wait_range : assert (!pending || queued_wait >= 1 && queued_wait <= WAIT_MAX);
      wait_count : assert (cycle != WAIT || count < WAIT_MAX);
      reset_asked :
      assert (!(cycle == RESET && !finished || pending && queued_kind == SCAN_RESET)
          || u_port_monitor.reset_asked);
      done_pending : assert (!(in_op && finished) || ended || scan_rsp.done);
      ended_in_last_cycle :
      assert (!ended || in_op && finished || u_port_monitor.fell && cycle == GAP);
      open_tracks_engine : assert (!(pending || in_op && !finished || scan_rsp.done) || op_open);
      monitor_op :
      assert ((u_port_monitor.op_kind == SCAN_WIR || u_port_monitor.op_kind == SCAN_WDR)
          ? u_port_monitor.op_shifts != 0 : !u_port_monitor.op_update && !u_port_monitor.op_capture
          && u_port_monitor.op_shifts == 0);
      cycle_kind :
      assert ((cycle == CAPTURE) <= (engine_kind == SCAN_WDR)
          && (cycle == SHIFT || cycle == UPDATE) <= (engine_kind == SCAN_WIR
          || engine_kind == SCAN_WDR) && (cycle == RESET) <= (engine_kind == SCAN_RESET)
          && (cycle == WAIT) <= (engine_kind == SCAN_WAIT));
      monitor_wir :
      assert (u_port_monitor.op_kind != SCAN_WIR || u_port_monitor.op_update
          && !u_port_monitor.op_capture);
      finished_in_last_cycle :
      assert (!(in_op && finished) || cycle == UPDATE
          || count == 0 && (cycle == RESET || cycle == WAIT || cycle == SHIFT
          && !u_port_monitor.op_update));
      wrstn_high_before_op : assert (u_port_monitor.wrstn_was_high || cycle == IDLE);
      finished_outside_op : assert (in_op || finished);
      done_finished : assert (!scan_rsp.done || finished);
      no_done_early : assert (!(in_op && !finished) || !ended && !scan_rsp.done);
      idle_counts :
      assert (in_op && !ended || u_port_monitor.shifts == 0
          && u_port_monitor.captures == 0 && u_port_monitor.updates == 0
          && u_port_monitor.resets == 0);
      queued_op :
      assert (!pending || queued_kind == u_port_monitor.op_kind
          && u_port_monitor.op_capture == (queued_kind == SCAN_WDR && queued_capture)
          && u_port_monitor.op_update == (queued_kind == SCAN_WIR
          || queued_kind == SCAN_WDR && queued_update) && (queued_kind != SCAN_WDR
          || queued_length == WDR_LEN_WIDTH'(u_port_monitor.op_shifts)) && (queued_kind != SCAN_WIR
          || rcfg.wir_length == WIR_LEN_WIDTH'(u_port_monitor.op_shifts)));
      pending_after_done : assert (!(pending && in_op) || finished);
      op_kind :
      assert (!(in_op && !ended) || pending || engine_kind == u_port_monitor.op_kind
          && (engine_kind != SCAN_WDR || engine_update == u_port_monitor.op_update));
      capture_cycle :
      assert (!(cycle == CAPTURE && !ended) || u_port_monitor.op_capture
          && 4'(count) + 4'd1 == u_port_monitor.op_shifts && u_port_monitor.shifts == 0
          && u_port_monitor.captures == 2'(counted) && u_port_monitor.updates == 0);
      shift_cycle :
      assert (!(cycle == SHIFT && !ended) || count < WAIT_WIDTH'(LENGTH_MAX)
          && 4'(count) + 4'd1 == shifts_left + 4'(counted)
          && u_port_monitor.captures == 2'(u_port_monitor.op_capture)
          && u_port_monitor.updates == 0 && u_port_monitor.resets == 0);
      update_cycle :
      assert (!(cycle == UPDATE && !ended) || u_port_monitor.op_update
          && shifts_left == 0 && u_port_monitor.captures == 2'(u_port_monitor.op_capture)
          && u_port_monitor.updates == 2'(counted) && u_port_monitor.resets == 0);
      reset_cycle :
      assert (!(cycle == RESET && !ended) || u_port_monitor.op_kind == SCAN_RESET
          && u_port_monitor.resets + 3'(count) + 3'd1 == 3'(RESET_CYCLES) + 3'(counted)
          && u_port_monitor.shifts == 0 && u_port_monitor.captures == 0
          && u_port_monitor.updates == 0);
      wait_cycle :
      assert (!(cycle == WAIT && !ended) || u_port_monitor.op_kind == SCAN_WAIT
          && u_port_monitor.shifts == 0 && u_port_monitor.captures == 0
          && u_port_monitor.updates == 0 && u_port_monitor.resets == 0);
      shift_range :
      assert (u_port_monitor.op_shifts <= 4'(LENGTH_MAX)
          && u_port_monitor.shifts <= u_port_monitor.op_shifts);
    end
  end

endmodule
