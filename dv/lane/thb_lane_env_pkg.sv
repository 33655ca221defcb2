package thb_lane_env_pkg;
  import thb_lane_pkg::*;

  typedef logic [MAX_GROUPS-1:0][CODE_WIDTH-1:0] codes_t;
  typedef logic [MAX_LANES-1:0] lanes_t;

  typedef enum int {
    FAULT_NONE,
    FAULT_STUCK0,
    FAULT_STUCK1,
    FAULT_OPEN
  } fault_e;

  // eye directions
  localparam int READ = 0;
  localparam int WRITE = 1;

  // the device's data sheet, as the registers must program it
  typedef struct packed {
    logic [5:0]  wir_length;
    logic [4:0]  channel_pos;
    logic [2:0]  channel_width;
    logic [31:0] opc_bypass;
    logic [31:0] opc_bnd_capture;
    logic [31:0] opc_bnd_drive;
    logic [31:0] opc_soft_repair;
    logic [31:0] opc_hard_repair;
    logic [31:0] opc_read_pattern;
    logic [31:0] opc_sticky;
    logic [11:0] len_bnd;
    logic [11:0] len_repair;
    logic [11:0] len_seed;
    logic [11:0] len_sticky;
    logic [31:0] read_seed;
    logic [23:0] program_time;
  } sheet_t;

  // PHY behaviour, per channel
  typedef struct packed {
    logic [15:0] drive_time;
    logic [15:0] sample_time;
    logic [23:0] check_time;
    logic [23:0] refresh_interval;
    logic [15:0] refresh_time;
    logic [1:0]  stall_kind;
    logic [15:0] stall_at;
  } phy_setup_t;

  localparam logic [1:0] STALL_NONE = 2'd0;
  localparam logic [1:0] STALL_DRIVE = 2'd1;
  localparam logic [1:0] STALL_SAMPLE = 2'd2;
  localparam logic [1:0] STALL_CHECK = 2'd3;

  // lane map of the build, set by the testbench at time 0
  thb_lane_map_t map;
  int num_channels;
  int tap_width;

  // pin faults and eyes of each channel, indexed by pin (the lane that owns it with no repair)
  fault_e fault_kind[MAX_CHANNELS][MAX_LANES];
  fault_e pending_kind[MAX_CHANNELS][MAX_LANES];
  int short_partner[MAX_CHANNELS][MAX_LANES];
  int eye_low[MAX_CHANNELS][2][MAX_LANES];
  int eye_high[MAX_CHANNELS][2][MAX_LANES];

  // delays in force at each PHY, per direction and lane
  int phy_tap[MAX_CHANNELS][2][MAX_LANES];

  // PHY measurements
  int phy_checks[MAX_CHANNELS];
  int phy_refreshes[MAX_CHANNELS];
  int phy_longest_check[MAX_CHANNELS];

  // open inputs float
  int unsigned noise = 32'h1234_5678;

  // checks
  int errors;
  int checks;

  function automatic void fail(string text);
    errors++;
    $display("ERROR %0t: %s", $time, text);
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  function automatic int num_lanes();
    return int'(map.num_lanes);
  endfunction

  function automatic int num_groups();
    return int'(map.num_groups);
  endfunction

  function automatic int group_size(int group);
    return int'(map.groups[group].size);
  endfunction

  // lane at a place of a group, places from 1
  function automatic int lane_at(int group, int place);
    for (int lane = 0; lane < num_lanes(); lane++) begin
      if (map.lanes[lane].grouped && int'(map.lanes[lane].group) == group &&
          int'(map.lanes[lane].place) == place)
        return lane;
    end
    return -1;
  endfunction

  function automatic bit is_spare(int lane);
    return map.lanes[lane].grouped &&
        int'(map.lanes[lane].place) == group_size(int'(map.lanes[lane].group));
  endfunction

  function automatic bit spare_in_force(codes_t codes, int lane);
    return is_spare(lane) && codes[map.lanes[lane].group] != 0;
  endfunction

  function automatic bit goes_to_device(int lane);
    return map.lanes[lane].dir inside {DIR_TO_DEVICE, DIR_BOTH};
  endfunction

  function automatic bit comes_from_device(int lane);
    return map.lanes[lane].dir inside {DIR_FROM_DEVICE, DIR_BOTH};
  endfunction

  // pin that carries a lane under the codes, -1 for the spare of a group in force
  function automatic int wire_of(codes_t codes, int lane);
    int group;
    int place;
    int code;
    if (!map.lanes[lane].grouped) return lane;
    group = int'(map.lanes[lane].group);
    place = int'(map.lanes[lane].place);
    code  = int'(codes[group]);
    if (code == 0 || place < code) return lane;
    if (place == group_size(group)) return -1;
    return lane_at(group, place + 1);
  endfunction

  // lane carried by a pin under the codes, -1 for an unused pin
  function automatic int lane_on_wire(codes_t codes, int pin);
    for (int lane = 0; lane < num_lanes(); lane++) begin
      if (wire_of(codes, lane) == pin) return lane;
    end
    return -1;
  endfunction

  function automatic bit wire_good(int channel, int pin);
    return fault_kind[channel][pin] == FAULT_NONE && short_partner[channel][pin] < 0;
  endfunction

  function automatic bit in_eye(int channel, int direction, int pin, int tap);
    return wire_good(channel, pin) && tap >= eye_low[channel][direction][pin] &&
        tap <= eye_high[channel][direction][pin];
  endfunction

  // value seen at the far end of a pin
  function automatic logic receive(int channel, int pin, lanes_t driven);
    int   partner;
    logic value;
    partner = short_partner[channel][pin];
    value   = driven[pin];
    if (partner >= 0) value = driven[pin] & driven[partner];
    case (fault_kind[channel][pin])
      FAULT_STUCK0: value = 1'b0;
      FAULT_STUCK1: value = 1'b1;
      FAULT_OPEN: begin
        noise = {noise[30:0], noise[31] ^ noise[21] ^ noise[1] ^ noise[0]};
        value = noise[0];
      end
      default: ;
    endcase
    return value;
  endfunction

  function automatic void clear_faults();
    for (int channel = 0; channel < MAX_CHANNELS; channel++) begin
      for (int pin = 0; pin < MAX_LANES; pin++) begin
        fault_kind[channel][pin] = FAULT_NONE;
        pending_kind[channel][pin] = FAULT_NONE;
        short_partner[channel][pin] = -1;
        for (int direction = 0; direction < 2; direction++) begin
          eye_low[channel][direction][pin]  = 0;
          eye_high[channel][direction][pin] = (1 << tap_width) - 1;
        end
      end
    end
  endfunction

  function automatic void add_short(int channel, int pin_a, int pin_b);
    short_partner[channel][pin_a] = pin_b;
    short_partner[channel][pin_b] = pin_a;
  endfunction

  // faults that wait for the first repair of their channel
  function automatic void activate_pending(int channel);
    for (int pin = 0; pin < MAX_LANES; pin++) begin
      if (pending_kind[channel][pin] != FAULT_NONE) begin
        fault_kind[channel][pin]   = pending_kind[channel][pin];
        pending_kind[channel][pin] = FAULT_NONE;
      end
    end
  endfunction

endpackage
