module thb_lane_flow
  import thb_lane_pkg::*;
#(
    parameter thb_lane_cfg_t CFG = THB_LANE_CFG_DEFAULT,
    parameter type scan_req_t = thb_lane_scan_req_t,
    parameter type scan_rsp_t = thb_lane_scan_rsp_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the channel mask, the training option and the raw scan fields are used here
    input  thb_lane_rcfg_t                          rcfg,
    // verilator lint_on UNUSEDSIGNAL
    input  thb_lane_cmd_t                           cmd,
    output thb_lane_status_t                        status,
    output logic                                    command_done,
    output thb_lane_err_t       [ MAX_CHANNELS-1:0] err_set,
    output logic                [CHANNEL_WIDTH-1:0] channel,
    output logic                                    abort,
    output scan_req_t                               scan_req,
    input  scan_rsp_t                               scan_rsp,
    output logic                                    wrck_run,
    input  logic                                    scan_idle,
    input  scan_req_t                               ict_scan_req,
    input  scan_req_t                               repair_scan_req,
    input  scan_req_t                               train_scan_req,
    output thb_lane_step_req_t                      ict_req,
    input  thb_lane_step_rsp_t                      ict_rsp,
    output thb_lane_step_req_t                      repair_req,
    output thb_lane_repair_op_e                     repair_op,
    input  thb_lane_step_rsp_t                      repair_rsp,
    input  logic                                    repairable,
    input  logic                                    hr_program,
    output thb_lane_step_req_t                      train_req,
    output logic                                    train_read,
    output logic                                    train_write,
    input  thb_lane_step_rsp_t                      train_rsp,
    output thb_lane_walk_req_t                      walk_req,
    input  logic                                    walk_done,
    input  thb_lane_walk_req_t                      ict_walk_req,
    input  thb_lane_walk_req_t                      train_walk_req,
    input  logic                                    lane_read,
    input  logic                [CHANNEL_WIDTH-1:0] lane_channel,
    input  logic                [   LANE_WIDTH-1:0] lane_index
);

  localparam int unsigned NC = CFG.NUM_CHANNELS;
  localparam logic [CHANNEL_WIDTH-1:0] LAST_CHANNEL = CHANNEL_WIDTH'(NC - 1);

  typedef enum logic [3:0] {
    STATE_INIT,
    STATE_INIT_WAIT,
    STATE_IDLE,
    STATE_NEXT_CHANNEL,
    STATE_ACTION,
    STATE_ACTION_WAIT,
    STATE_RAW_WIR,
    STATE_RAW_WDR,
    STATE_RAW_WAIT,
    STATE_END
  } state_e;

  typedef enum logic [3:0] {
    ACTION_HARD_READ,
    ACTION_ICT,
    ACTION_CLASSIFY,
    ACTION_SOFT,
    ACTION_RETEST,
    ACTION_CLASSIFY_RETEST,
    ACTION_TRAIN,
    ACTION_CLASSIFY_TRAIN,
    ACTION_HARD_REPAIR,
    ACTION_RESCAN
  } action_e;

  state_e                                 state;
  action_e                                action;
  action_e                                next_action;
  logic                                   next_last;
  logic                                   whole_flow;
  thb_lane_step_e                         single_step;
  logic                                   second_pass;
  logic                                   abort_q;
  logic                                   aborted_q;
  logic               [CHANNEL_WIDTH-1:0] channel_q;
  logic               [ MAX_CHANNELS-1:0] remaining;
  logic               [ MAX_CHANNELS-1:0] done_mask;
  logic               [CHANNEL_WIDTH-1:0] first_remaining;
  logic                                   unit_done;
  thb_lane_err_t                          unit_err;
  logic                                   watchdog;
  thb_lane_step_e                         status_step;
  logic                                   raw_sent;
  logic               [CHANNEL_WIDTH-1:0] init_channel;
  logic                                   init_sent;
  thb_lane_walk_req_t                     init_walk_req;
  thb_lane_walk_req_t                     read_walk_req;
  scan_req_t                              raw_scan_req;

  // next channel of a full flow, lowest first
  always_comb begin
    first_remaining = '0;
    for (int index = MAX_CHANNELS - 1; index >= 0; index--) begin
      if (remaining[index]) begin
        first_remaining = CHANNEL_WIDTH'(index);
      end
    end
  end

  // end of the running step
  always_comb begin
    unit_done = 1'b0;
    unit_err  = '0;
    case (action)
      ACTION_ICT, ACTION_RETEST: begin
        unit_done = ict_rsp.done;
        unit_err  = ict_rsp.err;
      end
      ACTION_TRAIN: begin
        unit_done = train_rsp.done;
        unit_err  = train_rsp.err;
      end
      default: begin
        unit_done = repair_rsp.done;
        unit_err  = repair_rsp.err;
      end
    endcase
  end

  assign watchdog = unit_err.ack_wdog || unit_err.check_wdog;

  // order of the actions on one channel
  always_comb begin
    next_action = action;
    next_last   = 1'b1;
    case (action)
      ACTION_HARD_READ: begin
        next_action = ACTION_ICT;
        next_last   = !whole_flow;
      end
      ACTION_ICT: begin
        next_action = ACTION_CLASSIFY;
        next_last   = 1'b0;
      end
      ACTION_CLASSIFY: begin
        next_action = repairable ? ACTION_SOFT : ACTION_TRAIN;
        next_last   = !whole_flow;
      end
      ACTION_SOFT: begin
        next_action = ACTION_RETEST;
        next_last   = 1'b0;
      end
      ACTION_RETEST: begin
        next_action = ACTION_CLASSIFY_RETEST;
        next_last   = 1'b0;
      end
      ACTION_CLASSIFY_RETEST: begin
        next_action = ACTION_TRAIN;
        next_last   = !whole_flow;
      end
      ACTION_TRAIN: begin
        next_action = ACTION_CLASSIFY_TRAIN;
        next_last   = !whole_flow || !rcfg.repair_once || second_pass;
      end
      ACTION_CLASSIFY_TRAIN: begin
        next_action = ACTION_SOFT;
        next_last   = !repairable;
      end
      default: begin
        next_action = action;
        next_last   = 1'b1;
      end
    endcase
  end

  // command and channel sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_INIT;
      action <= ACTION_HARD_READ;
      whole_flow <= 1'b0;
      single_step <= STEP_HARD_READ;
      second_pass <= 1'b0;
      abort_q <= 1'b0;
      aborted_q <= 1'b0;
      channel_q <= '0;
      remaining <= '0;
      done_mask <= '0;
      raw_sent <= 1'b0;
      init_channel <= '0;
      init_sent <= 1'b0;
    end else begin
      if (cmd.valid && cmd.cmd == CMD_ABORT && state != STATE_INIT && state != STATE_INIT_WAIT
          && state != STATE_IDLE) begin
        abort_q <= 1'b1;
      end
      case (state)
        STATE_INIT: begin
          init_sent <= 1'b1;
          state <= STATE_INIT_WAIT;
        end
        STATE_INIT_WAIT: begin
          init_sent <= 1'b0;
          if (walk_done) begin
            if (init_channel == LAST_CHANNEL) begin
              state <= STATE_IDLE;
            end else begin
              init_channel <= init_channel + CHANNEL_WIDTH'(1);
              state <= STATE_INIT;
            end
          end
        end
        STATE_IDLE: begin
          abort_q <= 1'b0;
          second_pass <= 1'b0;
          if (cmd.valid && cmd.cmd != CMD_ABORT && cmd.cmd != CMD_NONE) begin
            aborted_q   <= 1'b0;
            done_mask   <= '0;
            whole_flow  <= cmd.cmd == CMD_FLOW;
            single_step <= cmd.step;
            channel_q   <= cmd.channel;
            case (cmd.cmd)
              CMD_FLOW: begin
                remaining <= rcfg.channel_mask;
                state <= STATE_NEXT_CHANNEL;
              end
              CMD_STEP: begin
                state <= STATE_ACTION;
                case (cmd.step)
                  STEP_HARD_READ: action <= ACTION_HARD_READ;
                  STEP_ICT: action <= ACTION_ICT;
                  STEP_SOFT_REPAIR: action <= ACTION_SOFT;
                  default: action <= ACTION_TRAIN;
                endcase
              end
              CMD_RAW: begin
                channel_q <= rcfg.raw_channel;
                state <= STATE_RAW_WIR;
              end
              CMD_WRAPPER_RESET: begin
                action <= ACTION_RESCAN;
                state  <= STATE_ACTION;
              end
              default: begin
                action <= ACTION_HARD_REPAIR;
                state  <= STATE_ACTION;
              end
            endcase
          end
        end
        STATE_NEXT_CHANNEL: begin
          second_pass <= 1'b0;
          if (remaining == '0 || abort_q) begin
            state <= STATE_END;
          end else begin
            channel_q <= first_remaining;
            remaining[first_remaining] <= 1'b0;
            action <= ACTION_HARD_READ;
            state <= STATE_ACTION;
          end
        end
        STATE_ACTION: begin
          state <= STATE_ACTION_WAIT;
        end
        STATE_ACTION_WAIT: begin
          if (unit_done) begin
            if (abort_q) begin
              state <= STATE_END;
            end else if (watchdog || next_last) begin
              done_mask[channel_q] <= !watchdog;
              state <= whole_flow ? STATE_NEXT_CHANNEL : STATE_END;
            end else begin
              if (action == ACTION_CLASSIFY_TRAIN) begin
                second_pass <= 1'b1;
              end
              action <= next_action;
              state  <= STATE_ACTION;
            end
          end
        end
        STATE_RAW_WIR: begin
          raw_sent <= 1'b1;
          if (scan_rsp.ready && raw_sent) begin
            raw_sent <= 1'b0;
            state <= STATE_RAW_WDR;
          end
        end
        STATE_RAW_WDR: begin
          if (scan_rsp.done) begin
            raw_sent <= 1'b1;
            state <= STATE_RAW_WAIT;
          end
        end
        STATE_RAW_WAIT: begin
          if (scan_rsp.ready && raw_sent) begin
            raw_sent <= 1'b0;
          end
          if (scan_rsp.done) begin
            done_mask[channel_q] <= 1'b1;
            state <= STATE_END;
          end
        end
        default: begin
          // the command ends once WRCK has stopped
          if (scan_idle) begin
            aborted_q <= abort_q;
            state <= STATE_IDLE;
          end
        end
      endcase
    end
  end

  // step requests
  always_comb begin
    ict_req = '0;
    repair_req = '0;
    train_req = '0;
    ict_req.channel = channel_q;
    repair_req.channel = channel_q;
    train_req.channel = channel_q;
    repair_op = REPAIR_HARD_READ;
    case (action)
      ACTION_ICT, ACTION_RETEST: ict_req.start = state == STATE_ACTION;
      ACTION_TRAIN: train_req.start = state == STATE_ACTION;
      ACTION_CLASSIFY: begin
        repair_req.start = state == STATE_ACTION;
        repair_op = REPAIR_CLASSIFY;
      end
      ACTION_CLASSIFY_RETEST: begin
        repair_req.start = state == STATE_ACTION;
        repair_op = REPAIR_CLASSIFY_RETEST;
      end
      ACTION_CLASSIFY_TRAIN: begin
        repair_req.start = state == STATE_ACTION;
        repair_op = REPAIR_CLASSIFY_TRAIN;
      end
      ACTION_SOFT: begin
        repair_req.start = state == STATE_ACTION;
        repair_op = REPAIR_SOFT;
      end
      ACTION_HARD_REPAIR: begin
        repair_req.start = state == STATE_ACTION;
        repair_op = REPAIR_HARD;
      end
      ACTION_RESCAN: begin
        repair_req.start = state == STATE_ACTION;
        repair_op = REPAIR_RESCAN;
      end
      default: begin
        repair_req.start = state == STATE_ACTION;
        repair_op = REPAIR_HARD_READ;
      end
    endcase
  end

  assign train_read  = whole_flow || single_step == STEP_TRAIN_READ;
  assign train_write = whole_flow || single_step == STEP_TRAIN_WRITE;

  // error causes of the channel in work
  always_comb begin
    err_set = '0;
    if (state == STATE_ACTION_WAIT && unit_done) begin
      err_set[channel_q] = unit_err;
    end
  end

  // scan requests of the raw scan or of the engine at work
  always_comb begin
    raw_scan_req = '0;
    raw_scan_req.valid = raw_sent && (state == STATE_RAW_WIR || state == STATE_RAW_WAIT);
    raw_scan_req.channel = rcfg.raw_channel;
    raw_scan_req.opcode = rcfg.raw_opcode;
    raw_scan_req.length = rcfg.raw_length;
    raw_scan_req.capture = rcfg.raw_capture;
    raw_scan_req.update = rcfg.raw_update;
    raw_scan_req.kind = (state == STATE_RAW_WIR) ? SCAN_WIR : SCAN_WDR;
    if (raw_scan_req.valid) begin
      scan_req = raw_scan_req;
    end else if (ict_scan_req.valid) begin
      scan_req = ict_scan_req;
    end else if (repair_scan_req.valid) begin
      scan_req = repair_scan_req;
    end else begin
      scan_req = train_scan_req;
    end
  end

  assign wrck_run = state != STATE_INIT && state != STATE_INIT_WAIT && state != STATE_IDLE
      && state != STATE_END;

  // walk requests
  always_comb begin
    init_walk_req = '0;
    init_walk_req.valid = init_sent && state == STATE_INIT_WAIT;
    init_walk_req.walk = WALK_INIT;
    init_walk_req.channel = init_channel;
    read_walk_req = '0;
    read_walk_req.valid = lane_read && state == STATE_IDLE;
    read_walk_req.walk = WALK_READ;
    read_walk_req.channel = lane_channel;
    read_walk_req.lane = lane_index;
    if (init_walk_req.valid) begin
      walk_req = init_walk_req;
    end else if (ict_walk_req.valid) begin
      walk_req = ict_walk_req;
    end else if (train_walk_req.valid) begin
      walk_req = train_walk_req;
    end else begin
      walk_req = read_walk_req;
    end
  end

  // status
  always_comb begin
    case (action)
      ACTION_HARD_READ: status_step = STEP_HARD_READ;
      ACTION_ICT, ACTION_CLASSIFY: status_step = STEP_ICT;
      ACTION_SOFT, ACTION_RETEST, ACTION_CLASSIFY_RETEST: status_step = STEP_SOFT_REPAIR;
      ACTION_TRAIN, ACTION_CLASSIFY_TRAIN: begin
        status_step = (!whole_flow && single_step == STEP_TRAIN_WRITE) ?
            STEP_TRAIN_WRITE : STEP_TRAIN_READ;
      end
      default: status_step = STEP_HARD_READ;
    endcase
  end

  assign status.busy = state != STATE_IDLE;
  assign status.init = state == STATE_INIT || state == STATE_INIT_WAIT;
  assign status.hr_program = hr_program;
  assign status.aborting = abort_q;
  assign status.aborted = aborted_q;
  assign status.channel = channel_q;
  assign status.step = status_step;
  assign status.done_mask = done_mask;

  assign command_done = state == STATE_END && scan_idle;
  assign channel = channel_q;
  assign abort = abort_q;

  // invariants
  one_scan_requester :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {raw_scan_req.valid, ict_scan_req.valid, repair_scan_req.valid, train_scan_req.valid}
  ));

  one_walk_requester :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {init_walk_req.valid, ict_walk_req.valid, train_walk_req.valid, read_walk_req.valid}
  ));

  channel_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_ACTION |-> 32'(channel_q) < NC);

  one_step_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ict_req.start, repair_req.start, train_req.start}
  ));

endmodule
