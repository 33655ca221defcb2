package thb_lane_ref_pkg;
  import thb_lane_pkg::*;
  import thb_lane_env_pkg::*;

  // register settings the predictions depend on
  typedef struct {
    int half;
    int wir_length;
    int len_bnd;
    int len_repair;
    int len_seed;
    int len_sticky;
    int hr_wait;
    int tap_step;
    int min_eye;
    int check_count;
  } settings_t;

  // PHY response times, from the first cycle of a request to its acknowledge
  typedef struct {
    int drive;
    int sample;
    int check;
  } response_t;

  typedef struct {
    bit fail_to;
    bit fail_from;
    bit train_fail[2];
    int tap[2];
    int eye_start[2];
    int eye_length[2];
    bit trained[2];
  } lane_result_t;

  typedef struct {
    int outcome;
    int hard_codes;
    int soft_codes;
    int fail_count;
    bit no_spare;
    int candidate;
  } group_result_t;

  // one scan op: its length without the gap and its x
  typedef struct {
    int length;
    int x;
  } op_t;

  class lane_reference;
    settings_t           settings;
    response_t           response;
    int                  num_channels;
    codes_t              device_hard  [MAX_CHANNELS];
    codes_t              hard_codes   [MAX_CHANNELS];
    codes_t              soft_codes   [MAX_CHANNELS];
    lane_result_t        lanes        [MAX_CHANNELS] [ MAX_LANES];
    group_result_t       groups       [MAX_CHANNELS] [MAX_GROUPS];
    bit            [9:2] causes       [MAX_CHANNELS];
    bit            [9:2] dont_care    [MAX_CHANNELS];
    int                  reset_tap    [MAX_CHANNELS];

    function new(int channels);
      num_channels = channels;
      for (int channel = 0; channel < MAX_CHANNELS; channel++) begin
        device_hard[channel] = '0;
        reset_tap[channel]   = 0;
      end
      reset();
    endfunction

    // rst_n: the block forgets every code and result
    function void reset();
      for (int channel = 0; channel < MAX_CHANNELS; channel++) begin
        hard_codes[channel] = '0;
        soft_codes[channel] = '0;
        causes[channel] = '0;
        dont_care[channel] = '0;
        for (int lane = 0; lane < MAX_LANES; lane++) begin
          lanes[channel][lane] = '{default: 0};
          lanes[channel][lane].tap[READ] = reset_tap[channel];
          lanes[channel][lane].tap[WRITE] = reset_tap[channel];
        end
        for (int group = 0; group < MAX_GROUPS; group++) groups[channel][group] = '{default: 0};
      end
    endfunction

    function codes_t in_force(int channel);
      codes_t result;
      for (int group = 0; group < MAX_GROUPS; group++) begin
        result[group] = (soft_codes[channel][group] != 0) ? soft_codes[channel][group] : hard_codes[channel][group];
      end
      return result;
    endfunction

    function int taps();
      return ((1 << tap_width) - 1) / settings.tap_step + 1;
    endfunction

    // a pin is bad from the start, or once the channel carries a code
    function bit bad(int channel, int pin, codes_t codes);
      if (fault_kind[channel][pin] != FAULT_NONE || short_partner[channel][pin] >= 0) return 1;
      return codes != '0 && pending_kind[channel][pin] != FAULT_NONE;
    endfunction

    function bit compared(int lane, codes_t codes, bit to_device);
      if (spare_in_force(codes, lane)) return 0;
      return to_device ? goes_to_device(lane) : comes_from_device(lane);
    endfunction

    // steps

    function void hard_read(int channel);
      hard_codes[channel] = device_hard[channel];
      soft_codes[channel] = '0;
      for (int group = 0; group < num_groups(); group++) begin
        groups[channel][group].hard_codes = int'(hard_codes[channel][group]);
        groups[channel][group].soft_codes = 0;
        groups[channel][group].no_spare   = hard_codes[channel][group] != 0;
      end
    endfunction

    // interconnect test and the classing of every group
    function void ict(int channel, bit [MAX_GROUPS-1:0] repaired_now);
      codes_t codes;
      int failing[MAX_GROUPS];
      bit spare_failed[MAX_GROUPS];
      int failing_place[MAX_GROUPS];
      codes = in_force(channel);
      for (int group = 0; group < MAX_GROUPS; group++) begin
        failing[group] = 0;
        spare_failed[group] = 0;
        failing_place[group] = 0;
      end
      for (int lane = 0; lane < num_lanes(); lane++) begin
        int pin;
        bit lane_bad;
        pin = wire_of(codes, lane);
        lane_bad = pin >= 0 && bad(channel, pin, codes);
        lanes[channel][lane].fail_to = compared(lane, codes, 1) && lane_bad;
        lanes[channel][lane].fail_from = compared(lane, codes, 0) && lane_bad;
        if (lanes[channel][lane].fail_to || lanes[channel][lane].fail_from) begin
          if (!map.lanes[lane].grouped) causes[channel][2] = 1;
          else begin
            int group;
            group = int'(map.lanes[lane].group);
            failing[group]++;
            failing_place[group] = int'(map.lanes[lane].place);
            if (is_spare(lane)) spare_failed[group] = 1;
          end
        end
      end
      for (int group = 0; group < num_groups(); group++) begin
        group_result_t result;
        bit code_held;
        result = groups[channel][group];
        code_held = codes[group] != 0;
        result.fail_count = (failing[group] > 2) ? 2 : failing[group];
        result.candidate = 0;
        // a failed spare stays marked until the next HARD_READ
        result.no_spare = result.no_spare || hard_codes[channel][group] != 0 || spare_failed[group];
        if (repaired_now[group]) begin
          result.outcome = (failing[group] == 0) ? 1 : 3;
          if (failing[group] != 0) begin
            causes[channel][3] = 1;
            // the unrepairable cause may also be read into a failed repair
            dont_care[channel][2] = 1;
          end
        end else if (failing[group] == 0) begin
          result.outcome = code_held ? 1 : 0;
        end else if (failing[group] == 1 && !code_held && !spare_failed[group]) begin
          result.outcome   = 0;
          result.candidate = failing_place[group];
        end else if (failing[group] == 1 && !code_held) begin
          result.outcome = 0;
        end else begin
          result.outcome = 2;
          causes[channel][2] = 1;
        end
        if (!code_held && spare_failed[group]) causes[channel][4] = 1;
        groups[channel][group] = result;
      end
    endfunction

    function bit repairable(int channel);
      for (int group = 0; group < num_groups(); group++) begin
        if (groups[channel][group].candidate != 0 && in_force(channel) [group] == 0) return 1;
      end
      return 0;
    endfunction

    function void soft_repair(int channel);
      bit [MAX_GROUPS-1:0] repaired_now;
      repaired_now = '0;
      for (int group = 0; group < num_groups(); group++) begin
        if (groups[channel][group].candidate != 0 && hard_codes[channel][group] == 0 &&
            soft_codes[channel][group] == 0) begin
          soft_codes[channel][group] = CODE_WIDTH'(groups[channel][group].candidate);
          groups[channel][group].soft_codes = groups[channel][group].candidate;
          repaired_now[group] = 1;
        end
      end
      ict(channel, repaired_now);
    endfunction

    function void train(int channel, int direction);
      codes_t codes;
      codes = in_force(channel);
      for (int lane = 0; lane < num_lanes(); lane++) begin
        int pin;
        int run_start;
        bit run_open;
        int best_start;
        int best_length;
        lane_result_t result;
        result = lanes[channel][lane];
        result.trained[direction] = !spare_in_force(codes, lane) &&
            ((direction == READ) ? comes_from_device(lane) : map.lanes[lane].sticky_valid);
        result.eye_start[direction] = 0;
        result.eye_length[direction] = 0;
        if (!result.trained[direction]) begin
          lanes[channel][lane] = result;
          continue;
        end
        pin = wire_of(codes, lane);
        run_open = 0;
        run_start = 0;
        best_start = 0;
        best_length = 0;
        for (int step = 0; step < taps(); step++) begin
          int tap;
          bit pass;
          tap = step * settings.tap_step;
          pass = pin >= 0 && !bad(channel, pin, codes) && tap >= eye_low[channel][direction][pin] &&
              tap <= eye_high[channel][direction][pin];
          if (pass) begin
            if (!run_open) begin
              run_open  = 1;
              run_start = tap;
            end
            if (tap - run_start + 1 > best_length) begin
              best_length = tap - run_start + 1;
              best_start  = run_start;
            end
          end else run_open = 0;
        end
        result.eye_start[direction]  = best_start;
        result.eye_length[direction] = best_length;
        result.train_fail[direction] = best_length == 0 || best_length < settings.min_eye;
        if (result.train_fail[direction]) causes[channel][5] = 1;
        else result.tap[direction] = best_start + best_length / 2;
        lanes[channel][lane] = result;
      end
    endfunction

    function void flow (int channel);
      hard_read(channel);
      ict(channel, '0);
      if (repairable(channel)) soft_repair(channel);
      train(channel, READ);
      train(channel, WRITE);
    endfunction

    // hard repair: 0 refused, 1 programmed
    function bit hard_repair(int channel);
      bit any;
      any = 0;
      hard_codes[channel] = device_hard[channel];
      for (int group = 0; group < num_groups(); group++) begin
        groups[channel][group].hard_codes = int'(hard_codes[channel][group]);
        if (soft_codes[channel][group] != 0) begin
          any = 1;
          if (hard_codes[channel][group] != 0) begin
            causes[channel][6] = 1;
            return 0;
          end
        end
      end
      if (!any) begin
        causes[channel][6] = 1;
        return 0;
      end
      for (int group = 0; group < num_groups(); group++) begin
        if (soft_codes[channel][group] != 0) begin
          device_hard[channel][group] = soft_codes[channel][group];
          hard_codes[channel][group] = soft_codes[channel][group];
          groups[channel][group].hard_codes = int'(soft_codes[channel][group]);
          groups[channel][group].no_spare = 1;
        end
      end
      return 1;
    endfunction

    // step timing in WRCK cycles

    function int g(int x);
      int h;
      int value;
      h = settings.half;
      value = (x + 5 - h + 2 * h - 1) / (2 * h);
      return (value < 1) ? 1 : value;
    endfunction

    function int initial_cycles(int x);
      int value;
      value = (x + 1 + 2 * settings.half - 1) / (2 * settings.half);
      return (value < 1) ? 1 : value;
    endfunction

    function int cost(op_t ops[$], int first_x);
      int total;
      total = initial_cycles(first_x);
      for (int i = 0; i < ops.size(); i++) begin
        total += ops[i].length + ((i + 1 < ops.size()) ? g(ops[i+1].x) : 1);
      end
      return total;
    endfunction

    function int wir_op();
      return settings.wir_length + 1;
    endfunction

    function void add(ref op_t ops[$], input int length, input int x);
      op_t op;
      op.length = length;
      op.x = x;
      ops.push_back(op);
    endfunction

    function void hard_read_ops(ref op_t ops[$], input int first_x);
      add(ops, wir_op(), first_x);
      add(ops, settings.len_repair + 1, 1);
      add(ops, wir_op(), 2);
      add(ops, settings.len_repair + 1, 2);
      add(ops, wir_op(), 2);
    endfunction

    function void ict_ops(ref op_t ops[$], input int first_x);
      int patterns;
      patterns = 2 * pattern_bits(num_lanes());
      add(ops, wir_op(), first_x);
      for (int p = 0; p < patterns; p++)
      add(ops, settings.len_bnd + 1, response.drive + ((p == 0) ? 2 : 4));
      add(ops, wir_op(), 2);
      for (int p = 0; p < patterns; p++)
      add(ops, settings.len_bnd + 1, (p == 0) ? 2 : response.sample + 4);
      add(ops, wir_op(), response.sample + num_lanes() + 5);
    endfunction

    function void soft_repair_ops(ref op_t ops[$], input int first_x);
      add(ops, wir_op(), first_x);
      add(ops, settings.len_repair + 1, 2);
      add(ops, wir_op(), 2);
      ict_ops(ops, 3);
    endfunction

    function void train_read_ops(ref op_t ops[$], input int first_x);
      add(ops, wir_op(), first_x);
      add(ops, settings.len_seed + 1, 2);
      add(ops, wir_op(), taps() * (response.check + num_lanes() + 6) + num_lanes() + 4);
    endfunction

    function void train_write_ops(ref op_t ops[$], input int first_x);
      add(ops, wir_op(), first_x);
      for (int step = 0; step < taps(); step++) begin
        add(ops, settings.len_sticky + 1, (step == 0) ? 3 : 5);
        add(ops, settings.len_sticky + 1, response.check + 3);
      end
      add(ops, wir_op(), 2 * num_lanes() + 7);
    endfunction

    // one channel's flow; repaired tells whether SOFT_REPAIR runs
    function void flow_ops(ref op_t ops[$], input int first_x, input bit repaired);
      hard_read_ops(ops, first_x);
      ict_ops(ops, 3);
      if (repaired) soft_repair_ops(ops, 7);
      train_read_ops(ops, num_lanes() + 10);
      train_write_ops(ops, num_lanes() + 4);
    endfunction

    function int flow_cycles(bit repaired[$]);
      op_t ops[$];
      for (int i = 0; i < repaired.size(); i++) flow_ops(ops, (i == 0) ? 2 : 4, repaired[i]);
      return cost(ops, 2);
    endfunction

    function int step_cycles(int step);
      op_t ops[$];
      int first_x;
      first_x = 1;
      case (step)
        0: hard_read_ops(ops, 1);
        1: ict_ops(ops, 1);
        2: soft_repair_ops(ops, 1);
        3: begin
          train_read_ops(ops, num_lanes() + 4);
          first_x = num_lanes() + 4;
        end
        default: begin
          train_write_ops(ops, num_lanes() + 4);
          first_x = num_lanes() + 4;
        end
      endcase
      return cost(ops, first_x);
    endfunction

    function int hard_repair_cycles(bit refused);
      op_t ops[$];
      add(ops, wir_op(), 1);
      add(ops, settings.len_repair + 1, 1);
      if (!refused) begin
        add(ops, settings.len_repair + 1, 3);
        add(ops, settings.hr_wait, 1);
        add(ops, settings.len_repair + 1, 1);
      end
      add(ops, wir_op(), 2);
      return cost(ops, 1);
    endfunction

    function int wrapper_reset_cycles();
      op_t ops[$];
      add(ops, 4, 1);
      for (int channel = 0; channel < num_channels; channel++) begin
        add(ops, wir_op(), (channel == 0) ? 1 : 2);
        add(ops, settings.len_repair + 1, 2);
      end
      add(ops, wir_op(), 2);
      return cost(ops, 1);
    endfunction

    function int raw_cycles(int length, bit capture, bit update);
      op_t ops[$];
      add(ops, wir_op(), 1);
      add(ops, length + int'(capture) + int'(update), 1);
      return cost(ops, 1);
    endfunction

  endclass

endpackage
