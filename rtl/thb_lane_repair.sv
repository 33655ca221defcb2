module thb_lane_repair
  import thb_lane_pkg::*;
#(
    parameter thb_lane_cfg_t CFG = THB_LANE_CFG_DEFAULT,
    parameter type scan_req_t = thb_lane_scan_req_t,
    parameter type scan_rsp_t = thb_lane_scan_rsp_t
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the opcodes, the repair length and the program wait are used here
    input thb_lane_rcfg_t rcfg,
    // verilator lint_on UNUSEDSIGNAL
    input thb_lane_step_req_t step_req,
    input thb_lane_repair_op_e op,
    output thb_lane_step_rsp_t step_rsp,
    input logic abort,
    output scan_req_t scan_req,
    input scan_rsp_t scan_rsp,
    output logic buffer_load,
    output logic [CFG.MAX_WDR_BITS-1:0] buffer_load_data,
    // verilator lint_off UNUSEDSIGNAL
    // only the code fields of the repair register are read
    input logic [CFG.MAX_WDR_BITS-1:0] buffer_data,
    input logic [MAX_LANES-1:0] fail_to,
    input logic [MAX_LANES-1:0] fail_from,
    input logic [MAX_LANES-1:0] train_fail,
    // verilator lint_on UNUSEDSIGNAL
    input logic [CHANNEL_WIDTH-1:0] channel,
    output logic [MAX_GROUPS-1:0][CODE_WIDTH-1:0] codes,
    output logic [MAX_CHANNELS-1:0][MAX_GROUPS-1:0][CODE_WIDTH-1:0] remap,
    output logic repairable,
    output logic hr_program,
    input logic [CHANNEL_WIDTH-1:0] group_channel,
    input logic [GROUP_WIDTH-1:0] group_index,
    output thb_lane_group_state_t group_state,
    output logic [CODE_WIDTH-1:0] group_code
);

  localparam thb_lane_map_t MAP = lane_map(CFG.LANE_MAP);
  localparam int unsigned NC = CFG.NUM_CHANNELS;
  localparam int unsigned NUM_LANES = int'(MAP.num_lanes);
  localparam int unsigned NUM_GROUPS = int'(MAP.num_groups);
  localparam int unsigned BIT_INDEX_WIDTH = $clog2(CFG.MAX_WDR_BITS);
  localparam logic [CHANNEL_WIDTH-1:0] LAST_CHANNEL = CHANNEL_WIDTH'(NC - 1);

  typedef enum logic [4:0] {
    STATE_IDLE,
    STATE_COUNT,
    STATE_CLASSIFY,
    STATE_WIR_HARD,
    STATE_WIR_HARD_WAIT,
    STATE_READ,
    STATE_READ_WAIT,
    STATE_CHECK,
    STATE_WIR_SOFT,
    STATE_WIR_SOFT_WAIT,
    STATE_LOAD_SOFT,
    STATE_SOFT,
    STATE_SOFT_WAIT,
    STATE_APPLY_SOFT,
    STATE_LOAD_PROGRAM,
    STATE_PROGRAM,
    STATE_PROGRAM_WAIT,
    STATE_WAIT,
    STATE_WAIT_WAIT,
    STATE_READBACK,
    STATE_READBACK_WAIT,
    STATE_APPLY_HARD,
    STATE_RESET,
    STATE_RESET_WAIT,
    STATE_BYPASS,
    STATE_BYPASS_WAIT,
    STATE_DONE
  } state_e;

  state_e                                                                    state;
  thb_lane_repair_op_e                                                       op_q;
  logic                  [CHANNEL_WIDTH-1:0]                                 op_channel;
  thb_lane_err_t                                                             err;
  thb_lane_group_state_t [ MAX_CHANNELS-1:0][MAX_GROUPS-1:0]                 groups;
  logic                  [ MAX_CHANNELS-1:0][MAX_GROUPS-1:0][CODE_WIDTH-1:0] remap_q;
  logic                  [   MAX_GROUPS-1:0]                                 repaired_now;
  logic                  [   MAX_GROUPS-1:0][CODE_WIDTH-1:0]                 read_codes;
  logic                  [   MAX_GROUPS-1:0][CODE_WIDTH-1:0]                 scan_codes;
  logic                  [   MAX_GROUPS-1:0][CODE_WIDTH-1:0]                 program_codes;
  logic                  [   MAX_GROUPS-1:0][CODE_WIDTH-1:0]                 expected_codes;
  logic                  [   MAX_GROUPS-1:0]                                 program_groups;
  logic                  [   MAX_GROUPS-1:0]                                 refused_groups;
  logic                  [    MAX_LANES-1:0]                                 failing;
  logic                  [    MAX_LANES-1:0]                                 no_code_lane;
  logic                  [   MAX_GROUPS-1:0]                                 any_fail;
  logic                  [   MAX_GROUPS-1:0]                                 two_fail;
  logic                  [   MAX_GROUPS-1:0]                                 spare_fail;
  logic                  [   MAX_GROUPS-1:0][CODE_WIDTH-1:0]                 fail_place;
  logic                                                                      ungrouped_fail;
  logic                  [   MAX_GROUPS-1:0]                                 any_fail_q;
  logic                  [   MAX_GROUPS-1:0]                                 two_fail_q;
  logic                  [   MAX_GROUPS-1:0]                                 spare_fail_q;
  logic                  [   MAX_GROUPS-1:0][CODE_WIDTH-1:0]                 fail_place_q;
  logic                                                                      ungrouped_fail_q;
  thb_lane_group_state_t [   MAX_GROUPS-1:0]                                 current;
  logic                  [CHANNEL_WIDTH-1:0]                                 scan_channel;
  logic                                                                      abort_allowed;
  logic                  [   MAX_GROUPS-1:0]                                 has_code;
  logic                  [   MAX_GROUPS-1:0][CODE_WIDTH-1:0]                 read_in_force;

  // groups of the channel in work
  always_comb begin
    for (int group = 0; group < MAX_GROUPS; group++) begin
      current[group] = groups[op_channel][group];
    end
  end

  // codes in force of the channel in work, and with the hard codes just read
  always_comb begin
    for (int group = 0; group < MAX_GROUPS; group++) begin
      has_code[group] = remap_q[op_channel][group] != '0;
      read_in_force[group] = (current[group].soft_code != '0) ?
          current[group].soft_code : read_codes[group];
    end
  end

  // failing lanes, where a training failure counts only in a group without a code in force
  always_comb begin
    no_code_lane = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (MAP.lanes[lane].grouped) begin
        no_code_lane[lane] = remap_q[op_channel][MAP.lanes[lane].group] == '0;
      end
    end
    failing = fail_to | fail_from;
    if (op_q == REPAIR_CLASSIFY_TRAIN) begin
      failing = failing | (train_fail & no_code_lane);
    end
  end

  // failing lanes per group, at most ten lanes each
  always_comb begin
    any_fail = '0;
    two_fail = '0;
    spare_fail = '0;
    fail_place = '0;
    ungrouped_fail = 1'b0;
    for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
      if (failing[lane]) begin
        if (MAP.lanes[lane].grouped) begin
          two_fail[MAP.lanes[lane].group] = two_fail[MAP.lanes[lane].group]
              || any_fail[MAP.lanes[lane].group];
          any_fail[MAP.lanes[lane].group] = 1'b1;
          fail_place[MAP.lanes[lane].group] = MAP.lanes[lane].place;
          if (MAP.lanes[lane].place == MAP.groups[MAP.lanes[lane].group].size) begin
            spare_fail[MAP.lanes[lane].group] = 1'b1;
          end
        end else begin
          ungrouped_fail = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_fail_q <= '0;
      two_fail_q <= '0;
      spare_fail_q <= '0;
      fail_place_q <= '0;
      ungrouped_fail_q <= 1'b0;
    end else if (state == STATE_COUNT) begin
      any_fail_q <= any_fail;
      two_fail_q <= two_fail;
      spare_fail_q <= spare_fail;
      fail_place_q <= fail_place;
      ungrouped_fail_q <= ungrouped_fail;
    end
  end

  // repair register fields
  always_comb begin
    read_codes = '0;
    buffer_load_data = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      for (int index = 0; index < CODE_WIDTH; index++) begin
        read_codes[group][index] =
            buffer_data[BIT_INDEX_WIDTH'(MAP.groups[group].offset)+BIT_INDEX_WIDTH'($unsigned(
            index))];
        buffer_load_data[BIT_INDEX_WIDTH'(MAP.groups[group].offset)+
                         BIT_INDEX_WIDTH'($unsigned(index))] = (state == STATE_LOAD_PROGRAM) ?
            program_codes[group][index] : scan_codes[group][index];
      end
    end
  end

  // soft codes to scan, zero after a hard-repair read, with the candidates added by a soft repair,
  // or as kept for a rescan
  always_comb begin
    scan_codes = '0;
    program_codes = '0;
    program_groups = '0;
    refused_groups = '0;
    expected_codes = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      case (op_q)
        REPAIR_HARD_READ: scan_codes[group] = '0;
        REPAIR_SOFT: begin
          scan_codes[group] = current[group].soft_code;
          if (current[group].hard_code == '0 && current[group].soft_code == '0) begin
            scan_codes[group] = current[group].candidate;
          end
        end
        default: scan_codes[group] = groups[scan_channel][group].soft_code;
      endcase
      program_groups[group] = current[group].soft_code != '0;
      refused_groups[group] = program_groups[group] && read_codes[group] != '0;
      program_codes[group] = program_groups[group] ? current[group].soft_code : '0;
      expected_codes[group] = program_groups[group] ? current[group].soft_code : current[group].hard_code;
    end
  end

  assign abort_allowed = op_q != REPAIR_RESCAN;

  // sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      op_q <= REPAIR_HARD_READ;
      op_channel <= '0;
      scan_channel <= '0;
      err <= '0;
      groups <= '0;
      remap_q <= '0;
      repaired_now <= '0;
      hr_program <= 1'b0;
    end else begin
      case (state)
        STATE_IDLE: begin
          if (step_req.start) begin
            op_q <= op;
            op_channel <= step_req.channel;
            scan_channel <= step_req.channel;
            err <= '0;
            case (op)
              REPAIR_HARD_READ, REPAIR_HARD: state <= STATE_WIR_HARD;
              REPAIR_SOFT: state <= STATE_WIR_SOFT;
              REPAIR_RESCAN: begin
                scan_channel <= '0;
                state <= STATE_RESET;
              end
              default: state <= STATE_COUNT;
            endcase
          end
        end

        // classification
        STATE_COUNT: state <= STATE_CLASSIFY;
        STATE_CLASSIFY: begin
          err.unrepairable <= ungrouped_fail_q;
          for (int group = 0; group < NUM_GROUPS; group++) begin
            if (op_q != REPAIR_CLASSIFY_TRAIN || !has_code[group]) begin
              groups[op_channel][group].fail_count <= two_fail_q[group] ? 2'd2 :
                  any_fail_q[group] ? 2'd1 : 2'd0;
              groups[op_channel][group].candidate <= '0;
              if (op_q == REPAIR_CLASSIFY_RETEST && repaired_now[group]) begin
                if (any_fail_q[group]) begin
                  groups[op_channel][group].outcome <= OUTCOME_FAILED;
                  err.repair_failed <= 1'b1;
                end else begin
                  groups[op_channel][group].outcome <= OUTCOME_REPAIRED;
                end
              end else if (!any_fail_q[group]) begin
                groups[op_channel][group].outcome <= has_code[group] ?
                    OUTCOME_REPAIRED : OUTCOME_CLEAN;
              end else if (two_fail_q[group] || has_code[group]) begin
                groups[op_channel][group].outcome <= OUTCOME_UNREPAIRABLE;
                err.unrepairable <= 1'b1;
              end else if (spare_fail_q[group]) begin
                groups[op_channel][group].outcome <= OUTCOME_CLEAN;
              end else begin
                groups[op_channel][group].outcome   <= OUTCOME_CLEAN;
                groups[op_channel][group].candidate <= fail_place_q[group];
              end

              // failed spare, whatever the outcome
              if (spare_fail_q[group]) begin
                groups[op_channel][group].no_spare <= 1'b1;
                if (!has_code[group]) begin
                  err.no_spare <= 1'b1;
                end
              end
            end
          end
          if (op_q == REPAIR_CLASSIFY_RETEST) begin
            repaired_now <= '0;
          end
          state <= STATE_DONE;
        end

        // hard-repair register read
        STATE_WIR_HARD: if (scan_rsp.ready) state <= STATE_WIR_HARD_WAIT;
        STATE_WIR_HARD_WAIT: begin
          if (scan_rsp.done) begin
            state <= abort ? STATE_BYPASS : STATE_READ;
          end
        end
        STATE_READ: if (scan_rsp.ready) state <= STATE_READ_WAIT;
        STATE_READ_WAIT: begin
          if (scan_rsp.done) begin
            if (abort) begin
              state <= STATE_BYPASS;
            end else if (op_q == REPAIR_HARD) begin
              state <= STATE_CHECK;
            end else begin
              for (int group = 0; group < NUM_GROUPS; group++) begin
                groups[op_channel][group].hard_code <= read_codes[group];
                remap_q[op_channel][group] <= read_in_force[group];
              end
              state <= STATE_WIR_SOFT;
            end
          end
        end

        // soft-repair scan
        STATE_WIR_SOFT: if (scan_rsp.ready) state <= STATE_WIR_SOFT_WAIT;
        STATE_WIR_SOFT_WAIT: begin
          if (scan_rsp.done) begin
            state <= (abort && abort_allowed) ? STATE_BYPASS : STATE_LOAD_SOFT;
          end
        end
        STATE_LOAD_SOFT: state <= STATE_SOFT;
        STATE_SOFT: if (scan_rsp.ready) state <= STATE_SOFT_WAIT;
        STATE_SOFT_WAIT: if (scan_rsp.done) state <= STATE_APPLY_SOFT;
        STATE_APPLY_SOFT: begin
          case (op_q)
            REPAIR_HARD_READ: begin
              for (int group = 0; group < NUM_GROUPS; group++) begin
                groups[op_channel][group].soft_code <= '0;
                groups[op_channel][group].candidate <= '0;
                groups[op_channel][group].fail_count <= '0;
                groups[op_channel][group].no_spare <= current[group].hard_code != '0;
                groups[op_channel][group].outcome <= (current[group].hard_code != '0) ?
                    OUTCOME_REPAIRED : OUTCOME_CLEAN;
                remap_q[op_channel][group] <= current[group].hard_code;
              end
              state <= STATE_BYPASS;
            end
            REPAIR_SOFT: begin
              for (int group = 0; group < NUM_GROUPS; group++) begin
                groups[op_channel][group].soft_code <= scan_codes[group];
                repaired_now[group] <= scan_codes[group] != current[group].soft_code;
                if (scan_codes[group] != '0) begin
                  remap_q[op_channel][group] <= scan_codes[group];
                end
              end
              state <= STATE_BYPASS;
            end
            default: begin
              if (scan_channel == LAST_CHANNEL) begin
                state <= STATE_BYPASS;
              end else begin
                scan_channel <= scan_channel + CHANNEL_WIDTH'(1);
                state <= STATE_WIR_SOFT;
              end
            end
          endcase
        end

        // hard repair: refusal, program, wait and read-back
        STATE_CHECK: begin
          if (abort) begin
            state <= STATE_BYPASS;
          end else if (program_groups == '0 || refused_groups != '0) begin
            err.hr_refused <= 1'b1;
            state <= STATE_BYPASS;
          end else begin
            for (int group = 0; group < NUM_GROUPS; group++) begin
              groups[op_channel][group].hard_code <= read_codes[group];
              remap_q[op_channel][group] <= read_in_force[group];
            end
            state <= STATE_LOAD_PROGRAM;
          end
        end
        STATE_LOAD_PROGRAM: begin
          hr_program <= 1'b1;
          state <= STATE_PROGRAM;
        end
        STATE_PROGRAM: if (scan_rsp.ready) state <= STATE_PROGRAM_WAIT;
        STATE_PROGRAM_WAIT: if (scan_rsp.done) state <= STATE_WAIT;
        STATE_WAIT: if (scan_rsp.ready) state <= STATE_WAIT_WAIT;
        STATE_WAIT_WAIT: if (scan_rsp.done) state <= STATE_READBACK;
        STATE_READBACK: if (scan_rsp.ready) state <= STATE_READBACK_WAIT;
        STATE_READBACK_WAIT: if (scan_rsp.done) state <= STATE_APPLY_HARD;
        STATE_APPLY_HARD: begin
          hr_program <= 1'b0;
          for (int group = 0; group < NUM_GROUPS; group++) begin
            groups[op_channel][group].hard_code <= read_codes[group];
            remap_q[op_channel][group] <= read_in_force[group];
            groups[op_channel][group].no_spare <= read_codes[group] != '0
                || current[group].no_spare;
            if (read_codes[group] != expected_codes[group]) begin
              err.hr_mismatch <= 1'b1;
            end
          end
          state <= STATE_BYPASS;
        end

        // wrapper reset
        STATE_RESET: if (scan_rsp.ready) state <= STATE_RESET_WAIT;
        STATE_RESET_WAIT: if (scan_rsp.done) state <= STATE_WIR_SOFT;

        STATE_BYPASS: if (scan_rsp.ready) state <= STATE_BYPASS_WAIT;
        STATE_BYPASS_WAIT: if (scan_rsp.done) state <= STATE_DONE;
        default: state <= STATE_IDLE;
      endcase
    end
  end

  // scan ops
  always_comb begin
    scan_req = '0;
    scan_req.channel = scan_channel;
    scan_req.length = rcfg.len_repair;
    scan_req.wait_cycles = rcfg.hr_wait;
    case (state)
      STATE_WIR_HARD: begin
        scan_req.valid  = 1'b1;
        scan_req.kind   = SCAN_WIR;
        scan_req.opcode = rcfg.opc_hard_repair;
      end
      STATE_READ, STATE_READBACK: begin
        scan_req.valid   = 1'b1;
        scan_req.kind    = SCAN_WDR;
        scan_req.capture = 1'b1;
      end
      STATE_WIR_SOFT: begin
        scan_req.valid  = 1'b1;
        scan_req.kind   = SCAN_WIR;
        scan_req.opcode = rcfg.opc_soft_repair;
      end
      STATE_SOFT, STATE_PROGRAM: begin
        scan_req.valid  = 1'b1;
        scan_req.kind   = SCAN_WDR;
        scan_req.update = 1'b1;
      end
      STATE_WAIT: begin
        scan_req.valid = 1'b1;
        scan_req.kind  = SCAN_WAIT;
      end
      STATE_RESET: begin
        scan_req.valid = 1'b1;
        scan_req.kind  = SCAN_RESET;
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

  assign buffer_load = state == STATE_LOAD_SOFT || state == STATE_LOAD_PROGRAM;

  // outputs
  assign step_rsp.done = state == STATE_DONE;
  assign step_rsp.err = (state == STATE_DONE) ? err : '0;
  assign remap = remap_q;
  assign codes = remap_q[channel];
  always_comb begin
    group_state = '0;
    group_code  = '0;
    if (32'(group_channel) < NC && 32'(group_index) < NUM_GROUPS) begin
      group_state = groups[group_channel][group_index];
      group_code  = remap_q[group_channel][group_index];
    end
  end

  always_comb begin
    repairable = 1'b0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (current[group].candidate != '0 && current[group].hard_code == '0
          && current[group].soft_code == '0) begin
        repairable = 1'b1;
      end
    end
  end

  // invariants
  remap_is_code_in_force :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_IDLE |-> remap_q[channel] == remap_in_force(
      groups[channel]
  ));

  program_only_in_hard_repair :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_LOAD_PROGRAM |-> op_q == REPAIR_HARD
      && $past(
      state == STATE_CHECK && program_groups != '0 && refused_groups == '0
  ));

  program_busy_until_readback :
  assert property (@(posedge clk) disable iff (!rst_n)
      hr_program |-> state inside {STATE_PROGRAM, STATE_PROGRAM_WAIT, STATE_WAIT, STATE_WAIT_WAIT,
      STATE_READBACK, STATE_READBACK_WAIT, STATE_APPLY_HARD});

  scan_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_req.valid && !scan_rsp.ready |=> scan_req.valid && $stable(
      scan_req
  ));

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_spare_check
    spare_failure_recorded :
    assert property (@(posedge clk) disable iff (!rst_n)
        state == STATE_CLASSIFY && spare_fail_q[group]
        && (op_q != REPAIR_CLASSIFY_TRAIN || !has_code[group])
        |=> groups[op_channel][group].no_spare);
  end

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) step_req.start |-> state == STATE_IDLE);

  function automatic logic [MAX_GROUPS-1:0][CODE_WIDTH-1:0] remap_in_force(
      thb_lane_group_state_t [MAX_GROUPS-1:0] state_of);
    logic [MAX_GROUPS-1:0][CODE_WIDTH-1:0] in_force;
    for (int group = 0; group < MAX_GROUPS; group++) begin
      in_force[group] = (state_of[group].soft_code != '0) ?
          state_of[group].soft_code : state_of[group].hard_code;
    end
    return in_force;
  endfunction

endmodule
