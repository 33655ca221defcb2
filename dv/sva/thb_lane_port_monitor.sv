module thb_lane_port_monitor
  import thb_lane_pkg::*;
#(
    parameter int unsigned COUNT_WIDTH = WAIT_WIDTH + 1
) (
    input logic               clk,
    input logic               rst_n,
    input thb_lane_rcfg_t     rcfg,
    input thb_lane_scan_req_t scan_req,
    input thb_lane_scan_rsp_t scan_rsp,
    input thb_lane_wsp_t      wsp
);

  // port edges
  logic                                  wrck_prev;
  logic                                  wrstn_prev;
  logic                [            4:0] controls_prev;
  logic                [            4:0] controls;
  logic                                  fell;
  logic                                  rose;
  logic                                  toggled;
  logic                                  wrstn_was_high;

  // op in flight
  logic                                  waiting;
  logic                [            1:0] accept_age;
  logic                [            1:0] closing_falls;
  logic                                  start;
  logic                                  in_op;
  logic                                  accepted;
  thb_lane_scan_kind_e                   op_kind;
  logic                [COUNT_WIDTH-1:0] op_shifts;
  logic                                  op_capture;
  logic                                  op_update;
  logic                [COUNT_WIDTH-1:0] shifts;
  logic                [            1:0] captures;
  logic                [            1:0] updates;
  logic                [            2:0] resets;
  logic                [ HALF_WIDTH+1:0] since_toggle;
  logic                                  reset_asked;
  logic                                  done_before_fall;

  assign controls = {wsp.select_wir, wsp.capture_wr, wsp.shift_wr, wsp.update_wr, wsp.wsi};
  assign fell = wrck_prev && !wsp.wrck;
  assign rose = !wrck_prev && wsp.wrck;
  assign toggled = wrck_prev != wsp.wrck;
  assign accepted = scan_req.valid && scan_rsp.ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrck_prev <= 1'b0;
      wrstn_prev <= 1'b0;
      controls_prev <= '0;
      wrstn_was_high <= 1'b0;
    end else begin
      wrck_prev <= wsp.wrck;
      wrstn_prev <= wsp.wrstn;
      controls_prev <= controls;
      wrstn_was_high <= wrstn_was_high || wsp.wrstn;
    end
  end

  // op tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_kind <= SCAN_WAIT;
      op_shifts <= '0;
      op_capture <= 1'b0;
      op_update <= 1'b0;
    end else if (accepted) begin
      op_kind <= scan_req.kind;
      op_capture <= scan_req.kind == SCAN_WDR && scan_req.capture;
      op_update <= scan_req.kind == SCAN_WIR || scan_req.kind == SCAN_WDR && scan_req.update;
      case (scan_req.kind)
        SCAN_WIR: op_shifts <= COUNT_WIDTH'(rcfg.wir_length);
        SCAN_WDR: op_shifts <= COUNT_WIDTH'(scan_req.length);
        default:  op_shifts <= '0;
      endcase
    end
  end

  // An op starts at a falling edge seen two or more cycles after its acceptance, once the gap of
  // the op before has ended, and ends with the falling edge that ends its own gap, the second after
  // its done.
  assign start = waiting && fell && accept_age == 2'd2 && closing_falls <= 2'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      accept_age <= '0;
      closing_falls <= '0;
      in_op <= 1'b0;
    end else begin
      if (accepted) begin
        waiting <= 1'b1;
        accept_age <= 2'd1;
      end else if (start) begin
        waiting <= 1'b0;
      end else if (waiting && accept_age != 2'd2) begin
        accept_age <= accept_age + 2'd1;
      end
      if (scan_rsp.done) begin
        closing_falls <= 2'd2;
      end else if (fell && closing_falls != '0) begin
        closing_falls <= closing_falls - 2'd1;
      end
      if (start) begin
        in_op <= 1'b1;
      end else if (fell && closing_falls == 2'd1) begin
        in_op <= 1'b0;
      end
    end
  end

  // A RESET op is asked for until its done, and every op ends its last cycle at the first falling
  // edge after its done.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_asked <= 1'b0;
      done_before_fall <= 1'b0;
    end else begin
      if (accepted && scan_req.kind == SCAN_RESET) begin
        reset_asked <= 1'b1;
      end else if (scan_rsp.done) begin
        reset_asked <= 1'b0;
      end
      if (scan_rsp.done) begin
        done_before_fall <= 1'b1;
      end else if (fell) begin
        done_before_fall <= 1'b0;
      end
    end
  end

  // WRCK cycles of each kind in the op, counted at the rising edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shifts   <= '0;
      captures <= '0;
      updates  <= '0;
      resets   <= '0;
    end else if (scan_rsp.done) begin
      shifts   <= '0;
      captures <= '0;
      updates  <= '0;
      resets   <= '0;
    end else if (rose) begin
      if (wsp.shift_wr && shifts != '1) shifts <= shifts + 1'b1;
      if (wsp.capture_wr && captures != '1) captures <= captures + 1'b1;
      if (wsp.update_wr && updates != '1) updates <= updates + 1'b1;
      if (!wsp.wrstn && resets != '1) resets <= resets + 1'b1;
    end
  end

  // clk cycles since the last WRCK edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_toggle <= '0;
    end else if (toggled) begin
      since_toggle <= '0;
    end else if (since_toggle != '1) begin
      since_toggle <= since_toggle + 1'b1;
    end
  end

  // properties
  logic controls_off_edge;
  logic wrstn_off_edge;
  logic wrstn_outside_reset;
  logic wrck_paused;
  logic wrck_half_wrong;
  logic shift_count_wrong;

  assign controls_off_edge = controls != controls_prev && !fell;
  assign wrstn_off_edge = wsp.wrstn != wrstn_prev && !fell
      && !(wsp.wrstn && !wrstn_was_high && !wsp.wrck);
  assign wrstn_outside_reset = wrstn_prev && !wsp.wrstn && !(fell && reset_asked)
      || fell && done_before_fall && !wsp.wrstn;
  assign wrck_paused = in_op && since_toggle >= (HALF_WIDTH + 2)'(rcfg.wrck_half);
  assign wrck_half_wrong = in_op && toggled && since_toggle != (HALF_WIDTH + 2)'(rcfg.wrck_half) - 1;
  assign shift_count_wrong = scan_rsp.done && (shifts != op_shifts
      || captures != 2'(op_capture) || updates != 2'(op_update)
      || resets != ((op_kind == SCAN_RESET) ? 3'(RESET_CYCLES) : 3'd0));

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      port_controls_on_fall : assert (!controls_off_edge);
      port_wrstn_on_fall : assert (!wrstn_off_edge);
      port_wrstn_reset_only : assert (!wrstn_outside_reset);
      port_wrck_no_pause : assert (!wrck_paused);
      port_wrck_half : assert (!wrck_half_wrong);
      port_shift_count : assert (!shift_count_wrong);
    end
  end
`else
  port_controls_on_fall :
  assert property (@(posedge clk) disable iff (!rst_n) !controls_off_edge);

  port_wrstn_on_fall :
  assert property (@(posedge clk) disable iff (!rst_n) !wrstn_off_edge);

  port_wrstn_reset_only :
  assert property (@(posedge clk) disable iff (!rst_n) !wrstn_outside_reset);

  port_wrck_no_pause :
  assert property (@(posedge clk) disable iff (!rst_n) !wrck_paused);

  port_wrck_half :
  assert property (@(posedge clk) disable iff (!rst_n) !wrck_half_wrong);

  port_shift_count :
  assert property (@(posedge clk) disable iff (!rst_n) !shift_count_wrong);
`endif

endmodule
