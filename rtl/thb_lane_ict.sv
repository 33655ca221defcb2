module thb_lane_ict
  import thb_lane_pkg::*;
#(
    parameter thb_lane_cfg_t CFG = THB_LANE_CFG_DEFAULT,
    parameter type scan_req_t = thb_lane_scan_req_t,
    parameter type scan_rsp_t = thb_lane_scan_rsp_t
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the opcodes, the boundary length and the acknowledge watchdog are used here
    input  thb_lane_rcfg_t                                            rcfg,
    // verilator lint_on UNUSEDSIGNAL
    input  thb_lane_step_req_t                                        step_req,
    output thb_lane_step_rsp_t                                        step_rsp,
    input  logic                                                      abort,
    input  logic               [      MAX_GROUPS-1:0][CODE_WIDTH-1:0] codes,
    output scan_req_t                                                 scan_req,
    input  scan_rsp_t                                                 scan_rsp,
    output logic                                                      buffer_load,
    output logic               [CFG.MAX_WDR_BITS-1:0]                 buffer_load_data,
    // verilator lint_off UNUSEDSIGNAL
    // only the boundary bits of the lane map are compared
    input  logic               [CFG.MAX_WDR_BITS-1:0]                 buffer_data,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                                      drive_en,
    output logic                                                      drive_req,
    output logic               [       MAX_LANES-1:0]                 drive_data,
    input  logic                                                      drive_ack,
    output logic                                                      sample_req,
    input  logic                                                      sample_ack,
    // verilator lint_off UNUSEDSIGNAL
    // PHY lanes above the map are not compared
    input  logic               [       MAX_LANES-1:0]                 sample_data,
    // verilator lint_on UNUSEDSIGNAL
    output logic               [       MAX_LANES-1:0]                 fail_to,
    output logic               [       MAX_LANES-1:0]                 fail_from,
    output thb_lane_walk_req_t                                        walk_req,
    input  logic                                                      walk_done
);

  localparam thb_lane_map_t MAP = lane_map(CFG.LANE_MAP);
  localparam int unsigned NUM_LANES = int'(MAP.num_lanes);
  localparam int unsigned CODE_BITS = pattern_bits(NUM_LANES);
  localparam int unsigned BIT_INDEX_WIDTH = $clog2(CFG.MAX_WDR_BITS);
  localparam logic [PATTERN_WIDTH-1:0] LAST_BIT = PATTERN_WIDTH'(CODE_BITS - 1);

  typedef enum logic [4:0] {
    STATE_IDLE,
    STATE_WIR_TO,
    STATE_WIR_TO_WAIT,
    STATE_DRIVE,
    STATE_CAPTURE,
    STATE_CAPTURE_WAIT,
    STATE_COMPARE_TO,
    STATE_NEXT_TO,
    STATE_WIR_FROM,
    STATE_WIR_FROM_WAIT,
    STATE_LOAD,
    STATE_UPDATE,
    STATE_UPDATE_WAIT,
    STATE_SAMPLE,
    STATE_NEXT_FROM,
    STATE_RECORD,
    STATE_RECORD_WAIT,
    STATE_BYPASS,
    STATE_BYPASS_WAIT,
    STATE_DONE
  } state_e;

  state_e                             state;
  logic          [ CHANNEL_WIDTH-1:0] channel;
  logic          [ PATTERN_WIDTH-1:0] bit_index;
  logic                               invert;
  logic          [     MAX_LANES-1:0] pattern;
  logic          [     MAX_LANES-1:0] compare_to;
  logic          [     MAX_LANES-1:0] compare_from;
  logic          [     MAX_LANES-1:0] captured;
  logic          [     MAX_LANES-1:0] sampled;
  logic          [ACK_WDOG_WIDTH-1:0] watchdog;
  logic                               expired;
  logic          [     MAX_LANES-1:0] spare_in_use;
  thb_lane_err_t                      err;
  logic                               last_pattern;

  // lanes compared in each direction, except a spare that carries a repaired lane
  always_comb begin
    spare_in_use = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (MAP.lanes[lane].grouped && codes[MAP.lanes[lane].group] != '0) begin
        spare_in_use[lane] = MAP.lanes[lane].place == MAP.groups[MAP.lanes[lane].group].size;
      end
    end
  end

  always_comb begin
    compare_to   = '0;
    compare_from = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      compare_to[lane]   = MAP.lanes[lane].dir[0] && !spare_in_use[lane];
      compare_from[lane] = MAP.lanes[lane].dir[1] && !spare_in_use[lane];
    end
  end

  // pattern bit of each lane, from its code lane + 1, inverted in the second half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        pattern[lane] <= (((lane + 1) >> bit_index) & 1) != 0 ? !invert : invert;
      end
    end
  end

  // the map's wiring between lanes, PHY vectors and boundary bits
  always_comb begin
    drive_data = '0;
    buffer_load_data = '0;
    captured = '0;
    sampled = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      drive_data[MAP.lanes[lane].phy] = pattern[lane];
      if (MAP.lanes[lane].dir[1]) begin
        buffer_load_data[BIT_INDEX_WIDTH'(MAP.lanes[lane].bnd_from)] = pattern[lane];
      end
      captured[lane] = buffer_data[BIT_INDEX_WIDTH'(MAP.lanes[lane].bnd_to)];
      sampled[lane]  = sample_data[MAP.lanes[lane].phy];
    end
  end

  assign last_pattern = bit_index == LAST_BIT && invert;
  assign expired = watchdog == '0;

  // sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      channel <= '0;
      bit_index <= '0;
      invert <= 1'b0;
      fail_to <= '0;
      fail_from <= '0;
      watchdog <= '0;
      err <= '0;
    end else begin
      case (state)
        STATE_IDLE: begin
          if (step_req.start) begin
            channel <= step_req.channel;
            bit_index <= '0;
            invert <= 1'b0;
            fail_to <= '0;
            fail_from <= '0;
            err <= '0;
            state <= STATE_WIR_TO;
          end
        end
        STATE_WIR_TO: if (scan_rsp.ready) state <= STATE_WIR_TO_WAIT;
        STATE_WIR_TO_WAIT: begin
          if (scan_rsp.done) begin
            watchdog <= rcfg.ack_wdog;
            state <= abort ? STATE_BYPASS : STATE_DRIVE;
          end
        end
        STATE_DRIVE: begin
          watchdog <= watchdog - ACK_WDOG_WIDTH'(1);
          if (drive_ack) begin
            state <= STATE_CAPTURE;
          end else if (expired) begin
            err.ack_wdog <= 1'b1;
            state <= STATE_BYPASS;
          end
        end
        STATE_CAPTURE: if (scan_rsp.ready) state <= STATE_CAPTURE_WAIT;
        STATE_CAPTURE_WAIT: if (scan_rsp.done) state <= STATE_COMPARE_TO;
        STATE_COMPARE_TO: begin
          fail_to <= fail_to | (compare_to & (captured ^ pattern));
          if (abort) begin
            state <= STATE_BYPASS;
          end else if (last_pattern) begin
            bit_index <= '0;
            invert <= 1'b0;
            state <= STATE_WIR_FROM;
          end else begin
            state <= STATE_NEXT_TO;
            if (bit_index == LAST_BIT) begin
              bit_index <= '0;
              invert <= 1'b1;
            end else begin
              bit_index <= bit_index + PATTERN_WIDTH'(1);
            end
          end
        end
        STATE_NEXT_TO: begin
          watchdog <= rcfg.ack_wdog;
          state <= STATE_DRIVE;
        end
        STATE_WIR_FROM: if (scan_rsp.ready) state <= STATE_WIR_FROM_WAIT;
        STATE_WIR_FROM_WAIT: begin
          if (scan_rsp.done) begin
            state <= abort ? STATE_BYPASS : STATE_LOAD;
          end
        end
        STATE_LOAD: state <= STATE_UPDATE;
        STATE_UPDATE: if (scan_rsp.ready) state <= STATE_UPDATE_WAIT;
        STATE_UPDATE_WAIT: begin
          if (scan_rsp.done) begin
            watchdog <= rcfg.ack_wdog;
            state <= STATE_SAMPLE;
          end
        end
        STATE_SAMPLE: begin
          watchdog <= watchdog - ACK_WDOG_WIDTH'(1);
          if (sample_ack) begin
            fail_from <= fail_from | (compare_from & (sampled ^ pattern));
            if (abort) begin
              state <= STATE_BYPASS;
            end else if (last_pattern) begin
              state <= STATE_RECORD;
            end else begin
              state <= STATE_NEXT_FROM;
              if (bit_index == LAST_BIT) begin
                bit_index <= '0;
                invert <= 1'b1;
              end else begin
                bit_index <= bit_index + PATTERN_WIDTH'(1);
              end
            end
          end else if (expired) begin
            err.ack_wdog <= 1'b1;
            state <= STATE_BYPASS;
          end
        end
        STATE_NEXT_FROM: state <= STATE_LOAD;
        STATE_RECORD: state <= STATE_RECORD_WAIT;
        STATE_RECORD_WAIT: if (walk_done) state <= STATE_BYPASS;
        STATE_BYPASS: if (scan_rsp.ready) state <= STATE_BYPASS_WAIT;
        STATE_BYPASS_WAIT: if (scan_rsp.done) state <= STATE_DONE;
        default: state <= STATE_IDLE;
      endcase
    end
  end

  // scan ops
  always_comb begin
    scan_req = '0;
    scan_req.channel = channel;
    scan_req.length = rcfg.len_bnd;
    case (state)
      STATE_WIR_TO: begin
        scan_req.valid  = 1'b1;
        scan_req.kind   = SCAN_WIR;
        scan_req.opcode = rcfg.opc_bnd_capture;
      end
      STATE_CAPTURE: begin
        scan_req.valid   = 1'b1;
        scan_req.kind    = SCAN_WDR;
        scan_req.capture = 1'b1;
      end
      STATE_WIR_FROM: begin
        scan_req.valid  = 1'b1;
        scan_req.kind   = SCAN_WIR;
        scan_req.opcode = rcfg.opc_bnd_drive;
      end
      STATE_UPDATE: begin
        scan_req.valid  = 1'b1;
        scan_req.kind   = SCAN_WDR;
        scan_req.update = 1'b1;
      end
      STATE_BYPASS: begin
        scan_req.valid  = 1'b1;
        scan_req.kind   = SCAN_WIR;
        scan_req.opcode = rcfg.opc_bypass;
      end
      default: begin
      end
    endcase
  end

  assign buffer_load = state == STATE_LOAD;

  // PHY
  assign drive_en = state == STATE_DRIVE || state == STATE_CAPTURE || state == STATE_CAPTURE_WAIT
      || state == STATE_COMPARE_TO || state == STATE_NEXT_TO;
  assign drive_req = state == STATE_DRIVE;
  assign sample_req = state == STATE_SAMPLE;

  // results
  always_comb begin
    walk_req = '0;
    walk_req.valid = state == STATE_RECORD;
    walk_req.walk = WALK_RECORD;
    walk_req.channel = channel;
  end

  assign step_rsp.done = state == STATE_DONE;
  assign step_rsp.err  = (state == STATE_DONE) ? err : '0;

  if (CODE_BITS > MAX_PATTERN_BITS) begin : g_code_bits
    $error("the lane map has more lanes than the pattern counter can code");
  end

  // handshakes
  drive_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      drive_req && !drive_ack && !expired |=> drive_req && $stable(
      drive_data
  ));

  drive_drops_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) drive_req && drive_ack |=> !drive_req);

  sample_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_req && !sample_ack && !expired |=> sample_req);

  drive_en_covers_request :
  assert property (@(posedge clk) disable iff (!rst_n) drive_req |-> drive_en);

  sample_drops_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) sample_req && sample_ack |=> !sample_req);

  scan_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_req.valid && !scan_rsp.ready |=> scan_req.valid && $stable(
      scan_req
  ));

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) step_req.start |-> state == STATE_IDLE);

  codes_stable_in_test :
  assert property (@(posedge clk) disable iff (!rst_n)
      state != STATE_IDLE && state != STATE_DONE |-> $stable(
      codes
  ));

endmodule
