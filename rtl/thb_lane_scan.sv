module thb_lane_scan
  import thb_lane_pkg::*;
#(
    parameter thb_lane_cfg_t CFG = THB_LANE_CFG_DEFAULT,
    parameter type scan_req_t = thb_lane_scan_req_t,
    parameter type scan_rsp_t = thb_lane_scan_rsp_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the divider and WIR fields are used here
    input  thb_lane_rcfg_t                     rcfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                               run,
    input  scan_req_t                          scan_req,
    output scan_rsp_t                          scan_rsp,
    output logic                               idle,
    output logic                               buffer_start,
    output logic           [WDR_LEN_WIDTH-1:0] buffer_length,
    output logic                               buffer_shift,
    output logic                               buffer_shift_in,
    input  logic                               buffer_first,
    output thb_lane_wsp_t                      wsp,
    input  logic                               wso
);

  typedef enum logic [2:0] {
    CYCLE_IDLE    = 3'd0,
    CYCLE_CAPTURE = 3'd1,
    CYCLE_SHIFT   = 3'd2,
    CYCLE_UPDATE  = 3'd3,
    CYCLE_RESET   = 3'd4,
    CYCLE_WAIT    = 3'd5,
    CYCLE_GAP     = 3'd6
  } cycle_e;

  localparam int unsigned COUNT_WIDTH = WAIT_WIDTH;
  localparam logic [HALF_WIDTH-1:0] TAKE_COUNT = HALF_WIDTH'(WSO_TAKE_DELAY - 1);

  // divider
  logic                                    running;
  logic                                    wrck_q;
  logic                [   HALF_WIDTH-1:0] half_count;
  logic                                    toggle;
  logic                                    fall_edge;
  logic                                    take;

  // op state
  logic                                    pending;
  thb_lane_scan_kind_e                     queued_kind;
  logic                                    queued_capture;
  logic                                    queued_update;
  logic                [WDR_LEN_WIDTH-1:0] queued_length;
  logic                [  COUNT_WIDTH-1:0] queued_wait;
  logic                [ WIR_MAX_BITS-1:0] queued_wir;
  thb_lane_scan_kind_e                     kind;
  thb_lane_scan_kind_e                     next_kind;
  logic                                    update;
  logic                [ WIR_MAX_BITS-1:0] wir_shift;
  logic                [ WIR_MAX_BITS-1:0] wir_value;
  logic                [ WIR_MAX_BITS-1:0] channel_mask;
  cycle_e                                  cycle;
  cycle_e                                  next_cycle;
  logic                [  COUNT_WIDTH-1:0] count;
  logic                [  COUNT_WIDTH-1:0] next_count;
  logic                                    last_cycle;
  logic                                    starting;
  logic                                    done_q;
  logic                                    finished;
  logic                                    wso_sync;

  // 1500 output flops
  logic                                    wrstn_q;
  logic                                    select_q;
  logic                                    capture_q;
  logic                                    shift_q;
  logic                                    update_q;
  logic                                    wsi_q;

  // WRCK divider
  assign toggle = running && half_count == rcfg.wrck_half - HALF_WIDTH'(1);
  assign fall_edge = toggle && wrck_q;
  assign take = running && wrck_q && half_count == TAKE_COUNT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      wrck_q <= 1'b0;
      half_count <= '0;
    end else if (!running) begin
      running <= run || pending;
      wrck_q <= 1'b0;
      half_count <= '0;
    end else if (toggle) begin
      wrck_q <= !wrck_q;
      half_count <= '0;
      if (fall_edge && next_cycle == CYCLE_IDLE && !run) begin
        running <= 1'b0;
      end
    end else begin
      half_count <= half_count + HALF_WIDTH'(1);
    end
  end

  // WIR value: opcode with the channel field in place
  always_comb begin
    channel_mask = ((WIR_MAX_BITS'(1) << rcfg.wir_channel_width) - WIR_MAX_BITS'(1))
        << rcfg.wir_channel_pos;
    wir_value = (scan_req.opcode & ~channel_mask)
        | ((WIR_MAX_BITS'(scan_req.channel) << rcfg.wir_channel_pos) & channel_mask);
  end

  // request
  assign scan_rsp.ready = !pending;
  assign starting = fall_edge && pending && (cycle == CYCLE_IDLE || cycle == CYCLE_GAP);

  // The request waits in its own flops, so the op in its last cycle keeps its settings.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      queued_kind <= SCAN_WIR;
      queued_capture <= 1'b0;
      queued_update <= 1'b0;
      queued_length <= '0;
      queued_wait <= '0;
      queued_wir <= '0;
    end else if (scan_req.valid && !pending) begin
      pending <= 1'b1;
      queued_kind <= scan_req.kind;
      queued_capture <= scan_req.capture;
      queued_update <= scan_req.update;
      queued_length <= scan_req.length;
      queued_wait <= COUNT_WIDTH'(scan_req.wait_cycles);
      queued_wir <= wir_value;
    end else if (starting) begin
      pending <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind   <= SCAN_WIR;
      update <= 1'b0;
    end else if (starting) begin
      kind   <= queued_kind;
      update <= queued_update;
    end
  end

  assign next_kind = starting ? queued_kind : kind;


  // op sequence, one step per falling edge
  always_comb begin
    next_cycle = cycle;
    next_count = count;
    case (cycle)
      CYCLE_IDLE, CYCLE_GAP: begin
        next_cycle = CYCLE_IDLE;
        if (pending) begin
          case (queued_kind)
            SCAN_WIR: begin
              next_cycle = CYCLE_SHIFT;
              next_count = COUNT_WIDTH'(rcfg.wir_length) - COUNT_WIDTH'(1);
            end
            SCAN_WDR: begin
              next_cycle = queued_capture ? CYCLE_CAPTURE : CYCLE_SHIFT;
              next_count = COUNT_WIDTH'(queued_length) - COUNT_WIDTH'(1);
            end
            SCAN_RESET: begin
              next_cycle = CYCLE_RESET;
              next_count = COUNT_WIDTH'(RESET_CYCLES - 1);
            end
            default: begin
              next_cycle = CYCLE_WAIT;
              next_count = queued_wait - COUNT_WIDTH'(1);
            end
          endcase
        end
      end
      CYCLE_CAPTURE: next_cycle = CYCLE_SHIFT;
      CYCLE_SHIFT: begin
        if (count == '0) begin
          next_cycle = (kind == SCAN_WIR || update) ? CYCLE_UPDATE : CYCLE_GAP;
        end else begin
          next_count = count - COUNT_WIDTH'(1);
        end
      end
      CYCLE_RESET, CYCLE_WAIT: begin
        if (count == '0) begin
          next_cycle = CYCLE_GAP;
        end else begin
          next_count = count - COUNT_WIDTH'(1);
        end
      end
      default: next_cycle = CYCLE_GAP;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= CYCLE_IDLE;
      count <= '0;
    end else if (fall_edge) begin
      cycle <= next_cycle;
      count <= next_count;
    end
  end

  // the op ends with the WSO sample of its last cycle
  always_comb begin
    case (cycle)
      CYCLE_SHIFT: last_cycle = count == '0 && kind == SCAN_WDR && !update;
      CYCLE_UPDATE: last_cycle = 1'b1;
      CYCLE_RESET, CYCLE_WAIT: last_cycle = count == '0;
      default: last_cycle = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q   <= 1'b0;
      finished <= 1'b1;
    end else begin
      done_q <= take && last_cycle;
      if (take && last_cycle) begin
        finished <= 1'b1;
      end else if (starting) begin
        finished <= 1'b0;
      end
    end
  end

  assign scan_rsp.done = done_q;
  assign idle = !running && !pending;

  // WSO
  thb_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_wso_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (wso),
      .q    (wso_sync)
  );

  // WIR bits leave from their own register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wir_shift <= '0;
    end else if (starting) begin
      wir_shift <= queued_wir;
    end else if (take && cycle == CYCLE_SHIFT && kind == SCAN_WIR) begin
      wir_shift <= wir_shift >> 1;
    end
  end

  assign buffer_start = starting && queued_kind == SCAN_WDR;
  assign buffer_length = queued_length;
  assign buffer_shift = take && cycle == CYCLE_SHIFT && kind == SCAN_WDR;
  assign buffer_shift_in = wso_sync;

  // outputs change with the falling edge of WRCK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrstn_q   <= 1'b0;
      select_q  <= 1'b0;
      capture_q <= 1'b0;
      shift_q   <= 1'b0;
      update_q  <= 1'b0;
      wsi_q     <= 1'b0;
    end else if (fall_edge) begin
      wrstn_q <= next_cycle != CYCLE_RESET;
      select_q  <= next_kind == SCAN_WIR && (next_cycle == CYCLE_SHIFT || next_cycle == CYCLE_UPDATE);
      capture_q <= next_cycle == CYCLE_CAPTURE;
      shift_q <= next_cycle == CYCLE_SHIFT;
      update_q <= next_cycle == CYCLE_UPDATE;
      wsi_q     <= next_cycle == CYCLE_SHIFT
          && (next_kind == SCAN_WIR ? (starting ? queued_wir[0] : wir_shift[0]) : buffer_first);
    end else if (!running) begin
      wrstn_q <= 1'b1;
    end
  end

  assign wsp.wrck = wrck_q;
  assign wsp.wrstn = wrstn_q;
  assign wsp.select_wir = select_q;
  assign wsp.capture_wr = capture_q;
  assign wsp.shift_wr = shift_q;
  assign wsp.update_wr = update_q;
  assign wsp.wsi = wsi_q;

  if (CFG.MAX_WDR_BITS >= (1 << WDR_LEN_WIDTH)) begin : g_length_width
    $error("MAX_WDR_BITS does not fit the WDR length field");
  end

  // protocol invariants
  controls_change_on_fall :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      {wsp.select_wir, wsp.capture_wr, wsp.shift_wr, wsp.update_wr, wsp.wsi}
  ) |-> $fell(
      wsp.wrck
  ));

  wrstn_rises_with_wrck_low :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(wsp.wrstn) |-> !wsp.wrck);

  one_control :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {wsp.capture_wr, wsp.shift_wr, wsp.update_wr, !wsp.wrstn}
  ));

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_req.valid && !scan_rsp.ready |=> scan_req.valid);

  no_request_in_shift :
  assert property (@(posedge clk) disable iff (!rst_n) scan_req.valid && !pending |-> finished);

  done_after_op :
  assert property (@(posedge clk) disable iff (!rst_n) scan_rsp.done |-> $past(
      cycle != CYCLE_IDLE && cycle != CYCLE_GAP
  ));

  half_period_minimum :
  assert property (@(posedge clk) disable iff (!rst_n)
      running |-> rcfg.wrck_half >= HALF_WIDTH'(MIN_WRCK_HALF));

endmodule
