module thb_lane_results
  import thb_lane_pkg::*;
#(
    parameter thb_lane_cfg_t CFG = THB_LANE_CFG_DEFAULT
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  thb_lane_walk_req_t                                        walk_req,
    output logic                                                      walk_done,
    // verilator lint_off UNUSEDSIGNAL
    // lanes above the map are never walked
    input  logic               [    MAX_LANES-1:0]                    fail_to,
    input  logic               [    MAX_LANES-1:0]                    fail_from,
    input  logic               [    MAX_LANES-1:0]                    pass,
    // verilator lint_on UNUSEDSIGNAL
    input  logic               [   MAX_GROUPS-1:0][   CODE_WIDTH-1:0] codes,
    input  logic               [ MAX_CHANNELS-1:0][MAX_TAP_WIDTH-1:0] reset_tap,
    input  logic               [  MAX_TAP_WIDTH:0]                    min_eye,
    output logic                                                      tap_valid,
    output logic                                                      tap_write,
    output logic               [   LANE_WIDTH-1:0]                    tap_lane,
    output logic               [MAX_TAP_WIDTH-1:0]                    tap_value,
    output logic                                                      fail_valid,
    output logic               [   LANE_WIDTH-1:0]                    fail_lane,
    output logic                                                      read_valid,
    output thb_lane_result_t                                          read_result
);

  localparam thb_lane_map_t MAP = lane_map(CFG.LANE_MAP);
  localparam int unsigned NC = CFG.NUM_CHANNELS;
  localparam int unsigned NUM_LANES = int'(MAP.num_lanes);
  localparam int unsigned LANE_ADDR_WIDTH = $clog2(NUM_LANES);
  localparam int unsigned CHANNEL_ADDR_WIDTH = $clog2(NC);
  localparam int unsigned ADDR_WIDTH = CHANNEL_ADDR_WIDTH + LANE_ADDR_WIDTH;
  localparam int unsigned DEPTH = NC << LANE_ADDR_WIDTH;
  localparam int unsigned ENTRY_WIDTH = $bits(thb_lane_result_t);
  localparam int unsigned LANE_SPACE = 1 << LANE_WIDTH;
  localparam logic [LANE_WIDTH-1:0] LAST_LANE = LANE_WIDTH'(NUM_LANES - 1);

  // walk in progress
  logic                                                 active;
  thb_lane_walk_e                                       walk;
  logic             [CHANNEL_WIDTH-1:0]                 channel;
  logic                                                 write_dir;
  logic             [MAX_TAP_WIDTH-1:0]                 tap;
  logic             [   LANE_WIDTH-1:0]                 lane;
  logic             [   LANE_WIDTH-1:0]                 last_lane;

  // stage 1: entry read, stage 2: entry written
  logic                                                 read_enable;
  logic                                                 window_read;
  logic             [   ADDR_WIDTH-1:0]                 read_addr;
  logic                                                 stage1_valid;
  logic                                                 stage1_last;
  logic             [   LANE_WIDTH-1:0]                 stage1_lane;
  thb_lane_result_t                                     stage1_entry;
  thb_lane_result_t                                     updated;
  logic                                                 stage1_fail;
  logic                                                 stage1_tap_out;
  logic             [MAX_TAP_WIDTH-1:0]                 stage1_tap;
  logic                                                 stage2_valid;
  logic                                                 stage2_last;
  logic                                                 stage2_write;
  logic             [   LANE_WIDTH-1:0]                 stage2_lane;
  thb_lane_result_t                                     stage2_entry;
  logic                                                 stage2_fail;
  logic                                                 stage2_tap_out;
  logic             [MAX_TAP_WIDTH-1:0]                 stage2_tap;
  logic             [   ADDR_WIDTH-1:0]                 write_addr;
  logic             [  ENTRY_WIDTH-1:0]                 read_data;

  // lane properties from the map
  // lane vectors widened to every value of a lane number
  logic             [   LANE_SPACE-1:0]                 spare_in_use;
  logic             [   LANE_SPACE-1:0]                 read_lane;
  logic             [   LANE_SPACE-1:0]                 write_lane;
  logic             [   LANE_SPACE-1:0][LANE_WIDTH-1:0] phy_index;
  logic             [   LANE_SPACE-1:0]                 pass_all;
  logic             [   LANE_SPACE-1:0]                 fail_to_all;
  logic             [   LANE_SPACE-1:0]                 fail_from_all;
  logic                                                 trained;
  logic                                                 of_direction;
  logic                                                 lane_pass;

  // eye arithmetic
  logic             [MAX_TAP_WIDTH-1:0]                 run_start;
  logic             [  MAX_TAP_WIDTH:0]                 run_length;
  logic             [MAX_TAP_WIDTH-1:0]                 eye_start;
  logic             [  MAX_TAP_WIDTH:0]                 eye_length;
  logic             [MAX_TAP_WIDTH-1:0]                 centre;
  logic             [MAX_TAP_WIDTH-1:0]                 tap_in_force;

  always_comb begin
    spare_in_use = '0;
    read_lane = '0;
    write_lane = '0;
    phy_index = '0;
    for (int index = 0; index < NUM_LANES; index++) begin
      if (MAP.lanes[index].grouped && codes[MAP.lanes[index].group] != '0) begin
        spare_in_use[index] = MAP.lanes[index].place == MAP.groups[MAP.lanes[index].group].size;
      end
      read_lane[index]  = MAP.lanes[index].dir[1];
      write_lane[index] = MAP.lanes[index].sticky_valid;
      phy_index[index]  = MAP.lanes[index].phy;
    end
  end

  // walk control, one lane a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      walk <= WALK_INIT;
      channel <= '0;
      write_dir <= 1'b0;
      tap <= '0;
      lane <= '0;
      last_lane <= '0;
    end else if (walk_req.valid && !active && walk_req.walk != WALK_READ) begin
      active <= 1'b1;
      walk <= walk_req.walk;
      channel <= walk_req.channel;
      write_dir <= walk_req.write_dir;
      tap <= walk_req.tap;
      lane <= '0;
      last_lane <= LAST_LANE;
    end else if (active) begin
      lane <= lane + LANE_WIDTH'(1);
      if (lane == last_lane) begin
        active <= 1'b0;
      end
    end
  end

  // A window read goes straight to the RAM while no walk runs.
  assign window_read = walk_req.valid && walk_req.walk == WALK_READ && !active;
  assign read_enable = active && walk != WALK_INIT || window_read;

  // entries of one channel are LANE_SLOTS apart
  if (NC > 1) begin : g_channel_address
    assign read_addr = window_read ?
        {walk_req.channel[CHANNEL_ADDR_WIDTH-1:0], walk_req.lane[LANE_ADDR_WIDTH-1:0]} :
        {channel[CHANNEL_ADDR_WIDTH-1:0], lane[LANE_ADDR_WIDTH-1:0]};
    assign write_addr = {channel[CHANNEL_ADDR_WIDTH-1:0], stage2_lane[LANE_ADDR_WIDTH-1:0]};
  end else begin : g_lane_address
    assign read_addr = window_read ? walk_req.lane[LANE_ADDR_WIDTH-1:0] : lane[LANE_ADDR_WIDTH-1:0];
    assign write_addr = stage2_lane[LANE_ADDR_WIDTH-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= window_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage1_last  <= 1'b0;
      stage1_lane  <= '0;
    end else begin
      stage1_valid <= active;
      stage1_last  <= active && lane == last_lane;
      stage1_lane  <= lane;
    end
  end

  assign stage1_entry = thb_lane_result_t'(read_data);
  assign pass_all = LANE_SPACE'(pass);
  assign fail_to_all = LANE_SPACE'(fail_to);
  assign fail_from_all = LANE_SPACE'(fail_from);
  assign lane_pass = pass_all[stage1_lane];
  assign trained = (write_dir ? write_lane[stage1_lane] : read_lane[stage1_lane])
      && !spare_in_use[stage1_lane];
  assign of_direction = write_dir ? write_lane[stage1_lane] : read_lane[stage1_lane];

  // eye of the direction
  always_comb begin
    eye_start = write_dir ? stage1_entry.eye_start_write : stage1_entry.eye_start_read;
    eye_length = write_dir ? stage1_entry.eye_length_write : stage1_entry.eye_length_read;
    tap_in_force = write_dir ? stage1_entry.tap_write : stage1_entry.tap_read;
    run_start = stage1_entry.run_active ? stage1_entry.run_start : tap;
    run_length = {1'b0, tap} - {1'b0, run_start} + (MAX_TAP_WIDTH + 1)'(1);
    centre = eye_start + MAX_TAP_WIDTH'(eye_length >> 1);
  end

  // entry update
  always_comb begin
    updated = stage1_entry;
    stage1_fail = 1'b0;
    stage1_tap_out = 1'b0;
    stage1_tap = tap_in_force;
    case (walk)
      WALK_INIT: begin
        updated = '0;
        updated.tap_read = reset_tap[channel];
        updated.tap_write = reset_tap[channel];
      end
      WALK_RECORD: begin
        updated.fail_to   = fail_to_all[stage1_lane];
        updated.fail_from = fail_from_all[stage1_lane];
      end
      WALK_CLEAR: begin
        updated.run_active = 1'b0;
        updated.run_start  = '0;
        if (write_dir) begin
          updated.eye_start_write  = '0;
          updated.eye_length_write = '0;
          updated.train_fail_write = 1'b0;
        end else begin
          updated.eye_start_read  = '0;
          updated.eye_length_read = '0;
          updated.train_fail_read = 1'b0;
        end
      end
      WALK_EYE: begin
        if (trained) begin
          updated.run_active = lane_pass;
          updated.run_start  = lane_pass ? run_start : '0;
          if (lane_pass && run_length > eye_length) begin
            if (write_dir) begin
              updated.eye_start_write  = run_start;
              updated.eye_length_write = run_length;
            end else begin
              updated.eye_start_read  = run_start;
              updated.eye_length_read = run_length;
            end
          end
        end
      end
      WALK_FINISH: begin
        updated.run_active = 1'b0;
        updated.run_start = '0;
        stage1_tap_out = of_direction;
        if (trained) begin
          stage1_fail = eye_length == '0 || eye_length < min_eye;
          if (!stage1_fail) begin
            stage1_tap = centre;
            if (write_dir) begin
              updated.tap_write = centre;
            end else begin
              updated.tap_read = centre;
            end
          end
          if (write_dir) begin
            updated.train_fail_write = stage1_fail;
          end else begin
            updated.train_fail_read = stage1_fail;
          end
        end
      end
      WALK_RESTORE: begin
        updated.run_active = 1'b0;
        updated.run_start = '0;
        stage1_tap_out = of_direction;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
      stage2_last <= 1'b0;
      stage2_write <= 1'b0;
      stage2_lane <= '0;
      stage2_entry <= '0;
      stage2_fail <= 1'b0;
      stage2_tap_out <= 1'b0;
      stage2_tap <= '0;
    end else begin
      stage2_valid <= stage1_valid;
      stage2_last <= stage1_last;
      stage2_write <= stage1_valid;
      stage2_lane <= stage1_lane;
      stage2_entry <= updated;
      stage2_fail <= stage1_valid && stage1_fail;
      stage2_tap_out <= stage1_valid && stage1_tap_out;
      stage2_tap <= stage1_tap;
    end
  end


  thb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (stage2_write),
      .waddr(write_addr),
      .wdata(stage2_entry),
      .re   (read_enable),
      .raddr(read_addr),
      .rdata(read_data)
  );

  // outputs
  assign walk_done = stage2_valid && stage2_last;
  assign tap_valid = stage2_tap_out;
  assign tap_write = write_dir;
  assign tap_lane = phy_index[stage2_lane];
  assign tap_value = stage2_tap;
  assign fail_valid = stage2_fail;
  assign fail_lane = stage2_lane;
  assign read_result = stage1_entry;

  // invariants
  request_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req.valid |-> !active && !stage1_valid && !stage2_valid);

  window_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n) window_read |=> !active);

  channel_present :
  assert property (@(posedge clk) disable iff (!rst_n) walk_req.valid |-> 32'(walk_req.channel) < NC);

  write_behind_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage2_write && read_enable |-> write_addr != read_addr);

endmodule
