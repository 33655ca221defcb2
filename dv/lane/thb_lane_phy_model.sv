module thb_lane_phy_model
  import thb_lane_pkg::*;
  import thb_lane_env_pkg::*;
#(
    parameter int CHANNEL = 0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  thb_lane_phy_req_t       req,
    output thb_lane_phy_rsp_t       rsp,
    input  phy_setup_t              setup,
    input  logic              [7:0] reset_tap,
    input  codes_t                  device_codes,
    input  logic                    read_ready,
    input  lanes_t                  from_driven,
    output lanes_t                  to_driven,
    output logic                    write_strobe,
    output lanes_t                  write_pass
);

  lanes_t     drive_latched;
  codes_t     codes;

  int         drive_age;
  int         sample_age;
  int         check_age;
  int         check_limit;
  bit         drive_done;
  bit         sample_done;
  bit         check_done;
  int         drive_count;
  int         sample_count;
  int         check_count;
  bit         stalled;
  int         stray_ack;

  // refresh
  int         refresh_timer;
  bit         refresh_due;

  // measured
  int         longest_check;
  int         longest_drive;
  int         longest_sample;
  int         checks_seen;
  int         refreshes_let_in;
  int         delay_writes;
  int         broadcasts;
  int         remap_changes;

  phy_setup_t last_setup;
  codes_t     last_codes;

  assign codes = req.remap;

  function automatic bit trained(int direction, int lane);
    if (spare_in_force(codes, lane)) return 1'b0;
    if (direction == READ) return comes_from_device(lane);
    return map.lanes[lane].sticky_valid;
  endfunction

  function automatic int lane_of_phy(int phy);
    for (int lane = 0; lane < num_lanes(); lane++) begin
      if (int'(map.lanes[lane].phy) == phy) return lane;
    end
    return -1;
  endfunction

  function automatic lanes_t read_pass();
    lanes_t pass;
    int pin;
    pass = '0;
    for (int lane = 0; lane < num_lanes(); lane++) begin
      if (!comes_from_device(lane)) continue;
      pin = wire_of(codes, lane);
      if (pin < 0) continue;
      pass[map.lanes[lane].phy] = read_ready && wire_of(device_codes, lane) == pin &&
          in_eye(CHANNEL, READ, pin, phy_tap[CHANNEL][READ][lane]);
    end
    return pass;
  endfunction

  // per lane as the device sees it
  function automatic lanes_t device_write_pass();
    lanes_t pass;
    int pin;
    pass = '0;
    for (int lane = 0; lane < num_lanes(); lane++) begin
      pin = wire_of(device_codes, lane);
      if (pin < 0) continue;
      pass[lane] = lane_on_wire(codes, pin) == lane &&
          in_eye(CHANNEL, WRITE, pin, phy_tap[CHANNEL][WRITE][lane]);
    end
    return pass;
  endfunction

  function automatic lanes_t sample_now();
    lanes_t value;
    int pin;
    value = '0;
    for (int lane = 0; lane < num_lanes(); lane++) begin
      if (!comes_from_device(lane)) continue;
      pin = wire_of(codes, lane);
      if (pin >= 0) value[map.lanes[lane].phy] = receive(CHANNEL, pin, from_driven);
    end
    return value;
  endfunction

  function automatic bit stall(logic [1:0] kind, int count);
    return setup.stall_kind == kind && count == int'(setup.stall_at);
  endfunction

  // acknowledges, combinational so that a zero response time is possible
  always_comb begin
    rsp.drive_ack = req.drive_req && !drive_done && drive_age >= int'(setup.drive_time) &&
        !stall(STALL_DRIVE, drive_count);
    rsp.sample_ack = req.sample_req && !sample_done && sample_age >= int'(setup.sample_time) &&
        !stall(STALL_SAMPLE, sample_count);
    rsp.check_ack = req.check_req && !check_done && check_age >= check_limit &&
        !stall(STALL_CHECK, check_count);
    if (stray_ack == 1) begin
      rsp.drive_ack  = 1'b1;
      rsp.sample_ack = 1'b1;
      rsp.check_ack  = 1'b1;
    end
    rsp.sample_data = rsp.sample_ack ? sample_now() : '0;
    rsp.check_pass = !rsp.check_ack ? '0 : req.check_write ? '1 : read_pass();
    rsp.reset_tap = reset_tap;
    write_strobe = rsp.check_ack && req.check_req && req.check_write;
    write_pass = write_strobe ? device_write_pass() : '0;
  end

  always_comb begin
    to_driven = '0;
    if (req.drive_en) begin
      for (int lane = 0; lane < num_lanes(); lane++) begin
        int pin;
        if (!goes_to_device(lane)) continue;
        pin = wire_of(codes, lane);
        if (pin >= 0) to_driven[pin] = drive_latched[map.lanes[lane].phy];
      end
    end
  end

  function automatic void reset_state();
    for (int direction = 0; direction < 2; direction++) begin
      for (int lane = 0; lane < MAX_LANES; lane++)
      phy_tap[CHANNEL][direction][lane] = int'(reset_tap);
    end
    drive_latched = '0;
    drive_age = 0;
    sample_age = 0;
    check_age = 0;
    drive_done = 0;
    sample_done = 0;
    check_done = 0;
    stray_ack = 0;
    stalled = 0;
  endfunction

  // The state moves one time unit after the edge, so that the acknowledges, which are
  // combinational on it, never race with the block sampling them.
  always @(posedge clk or negedge rst_n) begin
    thb_lane_phy_req_t seen_req;
    thb_lane_phy_rsp_t seen_rsp;
    if (!rst_n) reset_state();
    else begin
      seen_req = req;
      seen_rsp = rsp;
      #1;
      if (!rst_n) reset_state();
      else begin
        if (setup != last_setup) begin
          drive_count  = 0;
          sample_count = 0;
          check_count  = 0;
          last_setup   = setup;
        end
        if (stray_ack > 0) stray_ack--;

        // drive
        if (seen_rsp.drive_ack && seen_req.drive_req) begin
          drive_latched = seen_req.drive_data;
          if (drive_age > longest_drive) longest_drive = drive_age;
          drive_done = 1;
          drive_count++;
        end
        if (seen_req.drive_req) drive_age++;
        else begin
          if (drive_age > 0 && !drive_done) begin
            stray_ack = 4;
            drive_count++;
          end
          drive_age  = 0;
          drive_done = 0;
        end

        // sample
        if (seen_rsp.sample_ack && seen_req.sample_req) begin
          if (sample_age > longest_sample) longest_sample = sample_age;
          sample_done = 1;
          sample_count++;
        end
        if (seen_req.sample_req) sample_age++;
        else begin
          if (sample_age > 0 && !sample_done) begin
            stray_ack = 4;
            sample_count++;
          end
          sample_age  = 0;
          sample_done = 0;
        end

        // check, with a refresh let in where one is due
        if (seen_req.check_req && check_age == 0 && !check_done) begin
          check_limit = int'(setup.check_time);
          if (refresh_due) begin
            check_limit += int'(setup.refresh_time);
            refresh_due = 0;
            refreshes_let_in++;
            phy_refreshes[CHANNEL]++;
          end
        end
        if (seen_rsp.check_ack && seen_req.check_req) begin
          if (check_age > longest_check) longest_check = check_age;
          check_done = 1;
          check_count++;
          checks_seen++;
          phy_checks[CHANNEL]++;
          if (check_age > phy_longest_check[CHANNEL]) phy_longest_check[CHANNEL] = check_age;
        end
        if (seen_req.check_req) check_age++;
        else begin
          if (check_age > 0 && !check_done) begin
            stray_ack = 4;
            check_count++;
          end
          check_age  = 0;
          check_done = 0;
        end

        if (setup.refresh_interval != 0) begin
          refresh_timer++;
          if (refresh_timer >= int'(setup.refresh_interval)) begin
            refresh_timer = 0;
            refresh_due   = 1;
          end
        end

        // delay writes
        if (seen_req.delay_valid) begin
          int direction;
          direction = seen_req.delay_write ? WRITE : READ;
          delay_writes++;
          if (!seen_req.training_active)
            fail($sformatf("phy %0d: delay write outside training", CHANNEL));
          if (int'(seen_req.delay_tap) >= (1 << tap_width))
            fail($sformatf("phy %0d: delay tap %0d above the tap width", CHANNEL, seen_req.delay_tap
                 ));
          if (seen_req.delay_all) begin
            broadcasts++;
            for (int lane = 0; lane < num_lanes(); lane++) begin
              if (trained(direction, lane))
                phy_tap[CHANNEL][direction][lane] = int'(seen_req.delay_tap);
            end
          end else begin
            int lane;
            lane = lane_of_phy(int'(seen_req.delay_lane));
            if (lane < 0)
              fail($sformatf("phy %0d: delay write to lane %0d", CHANNEL, seen_req.delay_lane));
            else phy_tap[CHANNEL][direction][lane] = int'(seen_req.delay_tap);
          end
        end
        if (seen_req.check_req && !seen_req.training_active)
          fail($sformatf("phy %0d: check outside training", CHANNEL));

        // faults that show once the channel is remapped
        if (codes != '0 && codes != last_codes) activate_pending(CHANNEL);
        last_codes = codes;

      end
    end
  end

  initial begin
    longest_check = 0;
    longest_drive = 0;
    longest_sample = 0;
    checks_seen = 0;
    refreshes_let_in = 0;
    delay_writes = 0;
    broadcasts = 0;
    refresh_timer = 0;
    refresh_due = 0;
    check_limit = 0;
    drive_count = 0;
    sample_count = 0;
    check_count = 0;
    last_setup = '0;
    remap_changes = 0;
  end

  always @(req.remap) remap_changes++;

endmodule
