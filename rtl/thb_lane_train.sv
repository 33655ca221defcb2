module thb_lane_train
  import thb_lane_pkg::*;
#(
    parameter thb_lane_cfg_t CFG = THB_LANE_CFG_DEFAULT,
    parameter type scan_req_t = thb_lane_scan_req_t,
    parameter type scan_rsp_t = thb_lane_scan_rsp_t
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the training, sticky, seed and watchdog fields are used here
    input  thb_lane_rcfg_t                            rcfg,
    // verilator lint_on UNUSEDSIGNAL
    input  thb_lane_step_req_t                        step_req,
    input  logic                                      read_dir,
    input  logic                                      write_dir,
    output thb_lane_step_rsp_t                        step_rsp,
    input  logic                                      abort,
    output scan_req_t                                 scan_req,
    input  scan_rsp_t                                 scan_rsp,
    output logic                                      buffer_load,
    output logic               [CFG.MAX_WDR_BITS-1:0] buffer_load_data,
    // verilator lint_off UNUSEDSIGNAL
    // only the sticky bits of the lane map are read
    input  logic               [CFG.MAX_WDR_BITS-1:0] buffer_data,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                      delay_valid,
    output logic                                      delay_all,
    output logic                                      delay_write,
    output logic               [      LANE_WIDTH-1:0] delay_lane,
    output logic               [   MAX_TAP_WIDTH-1:0] delay_tap,
    output logic                                      check_req,
    output logic                                      check_write,
    input  logic                                      check_ack,
    // verilator lint_off UNUSEDSIGNAL
    // PHY lanes above the map are not trained
    input  logic               [       MAX_LANES-1:0] check_pass,
    // verilator lint_on UNUSEDSIGNAL
    output logic               [    MAX_CHANNELS-1:0] training_active,
    output thb_lane_walk_req_t                        walk_req,
    input  logic                                      walk_done,
    output logic               [       MAX_LANES-1:0] pass,
    input  logic                                      tap_valid,
    input  logic                                      tap_write,
    input  logic               [      LANE_WIDTH-1:0] tap_lane,
    input  logic               [   MAX_TAP_WIDTH-1:0] tap_value,
    input  logic                                      fail_valid,
    input  logic               [      LANE_WIDTH-1:0] fail_lane,
    output logic               [       MAX_LANES-1:0] train_fail
);

  localparam thb_lane_map_t MAP = lane_map(CFG.LANE_MAP);
  localparam int unsigned NUM_LANES = int'(MAP.num_lanes);
  localparam int unsigned BIT_INDEX_WIDTH = $clog2(CFG.MAX_WDR_BITS);
  localparam logic [MAX_TAP_WIDTH:0] LAST_TAP = (MAX_TAP_WIDTH + 1)'((1 << CFG.TAP_WIDTH) - 1);

  typedef enum logic [4:0] {
    STATE_IDLE,
    STATE_CLEAR,
    STATE_CLEAR_WAIT,
    STATE_WIR,
    STATE_WIR_WAIT,
    STATE_LOAD_SEED,
    STATE_SEED,
    STATE_SEED_WAIT,
    STATE_BROADCAST,
    STATE_LOAD_STICKY,
    STATE_STICKY_CLEAR,
    STATE_STICKY_CLEAR_WAIT,
    STATE_WALK_IDLE,
    STATE_CHECK,
    STATE_STICKY_READ,
    STATE_STICKY_READ_WAIT,
    STATE_EYE,
    STATE_EYE_WAIT,
    STATE_NEXT,
    STATE_FINISH,
    STATE_FINISH_WAIT,
    STATE_RESTORE,
    STATE_RESTORE_WAIT,
    STATE_BYPASS,
    STATE_BYPASS_WAIT,
    STATE_DONE
  } state_e;

  state_e                               state;
  logic          [   CHANNEL_WIDTH-1:0] channel;
  logic                                 direction;
  logic                                 write_pending;
  logic          [   MAX_TAP_WIDTH-1:0] tap;
  logic          [     MAX_TAP_WIDTH:0] next_tap;
  logic                                 eye_pending;
  logic          [CHECK_WDOG_WIDTH-1:0] watchdog;
  thb_lane_err_t                        err;
  logic          [       MAX_LANES-1:0] read_pass;
  logic          [       MAX_LANES-1:0] write_pass;
  logic          [       MAX_LANES-1:0] fail_q;
  logic          [    MAX_CHANNELS-1:0] active_q;
  logic                                 stop;

  // pass vectors in lane order
  always_comb begin
    read_pass  = '0;
    write_pass = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      read_pass[lane] = check_pass[MAP.lanes[lane].phy];
      if (MAP.lanes[lane].sticky_valid) begin
        write_pass[lane] = !buffer_data[BIT_INDEX_WIDTH'(MAP.lanes[lane].sticky)];
      end
    end
  end

  assign next_tap = {1'b0, tap} + {1'b0, rcfg.tap_step};
  assign stop = abort || err.check_wdog;

  // sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      channel <= '0;
      direction <= 1'b0;
      write_pending <= 1'b0;
      tap <= '0;
      eye_pending <= 1'b0;
      watchdog <= '0;
      err <= '0;
      pass <= '0;
      fail_q <= '0;
      active_q <= '0;
    end else begin
      if (walk_done) begin
        eye_pending <= 1'b0;
      end
      if (fail_valid) begin
        fail_q[fail_lane] <= 1'b1;
        err.eye_min <= 1'b1;
      end
      case (state)
        STATE_IDLE: begin
          if (step_req.start) begin
            channel <= step_req.channel;
            direction <= !read_dir;
            write_pending <= read_dir && write_dir;
            err <= '0;
            fail_q <= '0;
            state <= STATE_CLEAR;
          end
        end

        // eye state of the direction, then its instruction
        STATE_CLEAR: state <= STATE_CLEAR_WAIT;
        STATE_CLEAR_WAIT: if (walk_done) state <= abort ? STATE_BYPASS : STATE_WIR;
        STATE_WIR: if (scan_rsp.ready) state <= STATE_WIR_WAIT;
        STATE_WIR_WAIT: begin
          if (scan_rsp.done) begin
            if (abort) begin
              state <= STATE_BYPASS;
            end else if (direction) begin
              tap <= '0;
              active_q[channel] <= 1'b1;
              state <= STATE_BROADCAST;
            end else begin
              state <= STATE_LOAD_SEED;
            end
          end
        end
        STATE_LOAD_SEED: state <= STATE_SEED;
        STATE_SEED: if (scan_rsp.ready) state <= STATE_SEED_WAIT;
        STATE_SEED_WAIT: begin
          if (scan_rsp.done) begin
            if (abort) begin
              state <= STATE_BYPASS;
            end else begin
              tap <= '0;
              active_q[channel] <= 1'b1;
              state <= STATE_BROADCAST;
            end
          end
        end

        // one tap: broadcast, check, pass vector to the walker
        STATE_BROADCAST: begin
          watchdog <= rcfg.check_wdog;
          state <= direction ? STATE_LOAD_STICKY : STATE_CHECK;
        end
        STATE_LOAD_STICKY: state <= STATE_STICKY_CLEAR;
        STATE_STICKY_CLEAR: if (scan_rsp.ready) state <= STATE_STICKY_CLEAR_WAIT;
        STATE_STICKY_CLEAR_WAIT: begin
          if (scan_rsp.done) begin
            state <= abort ? STATE_RESTORE : STATE_WALK_IDLE;
          end
        end
        STATE_WALK_IDLE: begin
          watchdog <= rcfg.check_wdog;
          if (!eye_pending) begin
            state <= STATE_CHECK;
          end
        end
        STATE_CHECK: begin
          watchdog <= watchdog - CHECK_WDOG_WIDTH'(1);
          if (check_ack) begin
            if (direction) begin
              state <= STATE_STICKY_READ;
            end else begin
              pass  <= read_pass;
              state <= STATE_EYE;
            end
          end else if (watchdog == '0) begin
            err.check_wdog <= 1'b1;
            state <= STATE_RESTORE;
          end
        end
        STATE_STICKY_READ: if (scan_rsp.ready) state <= STATE_STICKY_READ_WAIT;
        STATE_STICKY_READ_WAIT: begin
          if (scan_rsp.done) begin
            pass  <= write_pass;
            state <= STATE_EYE;
          end
        end
        STATE_EYE: begin
          eye_pending <= 1'b1;
          state <= direction ? STATE_NEXT : STATE_EYE_WAIT;
        end
        STATE_EYE_WAIT: if (walk_done) state <= STATE_NEXT;
        STATE_NEXT: begin
          if (abort) begin
            state <= STATE_RESTORE;
          end else if (next_tap > LAST_TAP) begin
            state <= STATE_FINISH;
          end else begin
            tap   <= next_tap[MAX_TAP_WIDTH-1:0];
            state <= STATE_BROADCAST;
          end
        end

        // centre rule, or the taps in force back after an abort or watchdog
        STATE_FINISH: if (!eye_pending) state <= STATE_FINISH_WAIT;
        STATE_FINISH_WAIT: if (walk_done) state <= STATE_BYPASS;
        STATE_RESTORE: if (!eye_pending) state <= STATE_RESTORE_WAIT;
        STATE_RESTORE_WAIT: if (walk_done) state <= STATE_BYPASS;
        STATE_BYPASS: if (scan_rsp.ready) state <= STATE_BYPASS_WAIT;
        STATE_BYPASS_WAIT: begin
          if (scan_rsp.done) begin
            if (write_pending && !stop) begin
              write_pending <= 1'b0;
              direction <= 1'b1;
              state <= STATE_CLEAR;
            end else begin
              active_q[channel] <= 1'b0;
              state <= STATE_DONE;
            end
          end
        end
        default: state <= STATE_IDLE;
      endcase
    end
  end

  // scan ops
  always_comb begin
    scan_req = '0;
    scan_req.channel = channel;
    scan_req.length = direction ? rcfg.len_sticky : rcfg.len_seed;
    case (state)
      STATE_WIR: begin
        scan_req.valid  = 1'b1;
        scan_req.kind   = SCAN_WIR;
        scan_req.opcode = direction ? rcfg.opc_sticky : rcfg.opc_read_pattern;
      end
      STATE_SEED, STATE_STICKY_CLEAR: begin
        scan_req.valid  = 1'b1;
        scan_req.kind   = SCAN_WDR;
        scan_req.update = 1'b1;
      end
      STATE_STICKY_READ: begin
        scan_req.valid   = 1'b1;
        scan_req.kind    = SCAN_WDR;
        scan_req.capture = 1'b1;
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

  // the seed fills bits 0 to 31 of the buffer, and the sticky clear shifts zeros
  assign buffer_load = state == STATE_LOAD_SEED || state == STATE_LOAD_STICKY;
  always_comb begin
    buffer_load_data = '0;
    if (state == STATE_LOAD_SEED) begin
      buffer_load_data[SEED_WIDTH-1:0] = rcfg.read_seed;
    end
  end

  // walks
  always_comb begin
    walk_req = '0;
    walk_req.channel = channel;
    walk_req.write_dir = direction;
    walk_req.tap = tap;
    case (state)
      STATE_CLEAR: begin
        walk_req.valid = 1'b1;
        walk_req.walk  = WALK_CLEAR;
      end
      STATE_EYE: begin
        walk_req.valid = 1'b1;
        walk_req.walk  = WALK_EYE;
      end
      STATE_FINISH: begin
        walk_req.valid = !eye_pending;
        walk_req.walk  = WALK_FINISH;
      end
      STATE_RESTORE: begin
        walk_req.valid = !eye_pending;
        walk_req.walk  = WALK_RESTORE;
      end
      default: begin
      end
    endcase
  end

  // PHY: broadcasts from the sweep, per-lane writes from the walker
  always_comb begin
    delay_valid = tap_valid;
    delay_all   = 1'b0;
    delay_write = tap_write;
    delay_lane  = tap_lane;
    delay_tap   = tap_value;
    if (state == STATE_BROADCAST) begin
      delay_valid = 1'b1;
      delay_all   = 1'b1;
      delay_write = direction;
      delay_lane  = '0;
      delay_tap   = tap;
    end
  end

  assign check_req = state == STATE_CHECK;
  assign check_write = direction;
  assign training_active = active_q;
  assign train_fail = fail_q;

  assign step_rsp.done = state == STATE_DONE;
  assign step_rsp.err = (state == STATE_DONE) ? err : '0;

  // handshakes and invariants
  check_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_req && !check_ack && watchdog != '0 |=> check_req && $stable(
      check_write
  ));

  active_in_check :
  assert property (@(posedge clk) disable iff (!rst_n) check_req |-> training_active[channel]);

  check_drops_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) check_req && check_ack |=> !check_req);

  broadcast_alone :
  assert property (@(posedge clk) disable iff (!rst_n) state == STATE_BROADCAST |-> !tap_valid);

  tap_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      delay_valid |-> ({1'b0, delay_tap} >> CFG.TAP_WIDTH) == '0);

  active_only_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_IDLE |-> training_active == '0);

  scan_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_req.valid && !scan_rsp.ready |=> scan_req.valid && $stable(
      scan_req
  ));

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) step_req.start |-> state == STATE_IDLE);

endmodule
