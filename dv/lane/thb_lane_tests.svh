// tests of the lane sequencer testbench, included into its top

// lanes of a group, data lanes first, the spare last
function automatic int data_lane(int group, int index);
  return lane_at(group, 1 + index % (group_size(group) - 1));
endfunction

function automatic int spare_lane(int group);
  return lane_at(group, group_size(group));
endfunction

function automatic int first_ungrouped();
  for (int lane = 0; lane < num_lanes(); lane++) if (!map.lanes[lane].grouped) return lane;
  return -1;
endfunction

function automatic logic [7:0] all_channels();
  return 8'((1 << NC) - 1);
endfunction

// full flow on the channels of mask, checked against the reference
task automatic flow (logic [7:0] mask, bit timed = 1, bit lanes_too = 1);
  logic [31:0] status;
  bit repaired[$];
  int cycles;
  for (int channel = 0; channel < NC; channel++) begin
    if (!mask[channel]) continue;
    ref_model.hard_read(channel);
    ref_model.ict(channel, '0);
    repaired.push_back(ref_model.repairable(channel));
    if (repaired[$]) ref_model.soft_repair(channel);
    ref_model.train(channel, READ);
    ref_model.train(channel, WRITE);
  end
  write_reg(CHAN_MASK, 32'(mask));
  if (timed) run_timed(command(1), ref_model.flow_cycles(repaired), "FLOW", status);
  else run(command(1), cycles, status);
  check(status[23:16] == mask, $sformatf("FLOW: DONE_MASK 0x%02h, mask 0x%02h", status[23:16], mask
        ));
  check(!status[ABORTED], "FLOW: ended as aborted");
  check(status[31:24] == 0, "FLOW: training_active left high");
  for (int channel = 0; channel < NC; channel++) begin
    if (mask[channel]) compare_channel(channel, lanes_too);
  end
  events++;
endtask

task automatic step(int code, int channel, bit timed = 1);
  logic [31:0] status;
  int cycles;
  string names[5] = '{"HARD_READ", "ICT", "SOFT_REPAIR", "TRAIN_READ", "TRAIN_WRITE"};
  case (code)
    0: ref_model.hard_read(channel);
    1: ref_model.ict(channel, '0);
    2: ref_model.soft_repair(channel);
    3: ref_model.train(channel, READ);
    default: ref_model.train(channel, WRITE);
  endcase
  if (timed) run_timed(command(2, code, channel), ref_model.step_cycles(code), names[code], status);
  else run(command(2, code, channel), cycles, status);
  check(status[16+channel] && !status[ABORTED], $sformatf("%s: status 0x%08h", names[code], status
        ));
endtask

task automatic hard_repair(int channel, bit expect_program);
  logic [31:0] status;
  bit programmed;
  programmed = ref_model.hard_repair(channel);
  check(programmed == expect_program, "reference: hard repair outcome not as the test planned");
  write_reg(INT_STATUS, 32'h3FF);
  write_reg(ARM, KEY);
  read_reg(STATUS, status);
  check(status[ARMED], "ARM: STATUS.ARMED not set by the key");
  run_timed(command(5, 0, channel), ref_model.hard_repair_cycles(!programmed), "HARD_REPAIR",
            status);
  check(!status[ARMED] && !status[HR_PROGRAM], "HARD_REPAIR: armed or program flag left set");
  check(device.hard_codes[channel] == ref_model.device_hard[channel], $sformatf(
        "HARD_REPAIR: device fuses %h, reference %h",
        device.hard_codes[channel],
        ref_model.device_hard[channel]
        ));
  expect_cause(channel, E_HR_REFUSED, !programmed);
  expect_cause(channel, E_HR_MISMATCH, 0);
endtask

// waits for a condition on the port side, up to a limit of cycles
task automatic wait_checks(int channel, int count);
  int start;
  start = phy_checks[channel];
  while (phy_checks[channel] < start + count) @(posedge clk);
endtask

task automatic abort_and_wait(output logic [31:0] status);
  write_reg(CMD, command(6));
  wait_idle(status, 16);
  check(status[ABORTED], "ABORT: STATUS.ABORTED not set");
  check(status[31:24] == 0, "ABORT: training_active left high");
  check(int'(device.inst) == 0, "ABORT: WIR not left in bypass");
endtask

// taps in force at the PHY against the reference
task automatic compare_taps(int channel);
  for (int lane = 0; lane < num_lanes(); lane++) begin
    for (int direction = 0; direction < 2; direction++) begin
      check(phy_tap[channel][direction][lane] == ref_model.lanes[channel][lane].tap[direction],
            $sformatf(
            "channel %0d lane %0d dir %0d: PHY tap %0d, reference %0d",
            channel,
            lane,
            direction,
            phy_tap[channel][direction][lane],
            ref_model.lanes[channel][lane].tap[direction]
            ));
    end
  end
endtask

// repair codes as the repair WDR holds them
function automatic logic [31:0] codes_word(codes_t codes);
  logic [31:0] word;
  word = '0;
  for (int group = 0; group < num_groups(); group++) begin
    for (int b = 0; b < CODE_WIDTH; b++) word[int'(map.groups[group].offset)+b] = codes[group][b];
  end
  return word;
endfunction

// group with room for a repair
function automatic int byte_group(int index);
  return (num_groups() > 2) ? 2 + index % (num_groups() - 2) : index % num_groups();
endfunction

task automatic test_no_fault();
  flow (all_channels());
endtask

task automatic test_fault_per_group();
  fault_e kinds[3] = '{FAULT_STUCK0, FAULT_STUCK1, FAULT_OPEN};
  for (int channel = 0; channel < NC; channel += (NC > 1) ? NC - 1 : 1) begin
    for (int group = 0; group < num_groups(); group++) begin
      set_fault(channel, data_lane(group, group + channel), kinds[(group+channel)%3]);
    end
  end
  flow (all_channels() & 8'h81 | 8'h01);
endtask

task automatic test_two_faults();
  int group;
  group = byte_group(1);
  set_fault(0, data_lane(group, 0), FAULT_STUCK1);
  set_fault(0, data_lane(group, 2), FAULT_STUCK0);
  flow (8'h01);
  expect_cause(0, E_UNREPAIRABLE);
endtask

task automatic test_faulty_spare();
  set_fault(0, spare_lane(byte_group(0)), FAULT_STUCK0);
  set_fault(0, spare_lane(0), FAULT_OPEN);
  set_fault(0, data_lane(0, 0), FAULT_STUCK1);
  flow (8'h01);
  expect_cause(0, E_NO_SPARE);
  expect_cause(0, E_UNREPAIRABLE);
endtask

task automatic test_spare_with_data_lane();
  set_fault(0, spare_lane(0), FAULT_OPEN);
  set_fault(0, data_lane(0, 1), FAULT_STUCK0);
  flow (8'h01);
  expect_cause(0, E_NO_SPARE);
  expect_cause(0, E_UNREPAIRABLE);
endtask

task automatic test_shorts_across_groups();
  add_short(0, data_lane(byte_group(0), 1), data_lane(byte_group(1), 3));
  if (first_ungrouped() >= 0) add_short(NC - 1, data_lane(0, 0), first_ungrouped());
  flow (8'h01 | 8'(1 << (NC - 1)));
  if (first_ungrouped() >= 0) expect_cause(NC - 1, E_UNREPAIRABLE);
endtask

task automatic test_fault_after_remap();
  int group;
  group = byte_group(0);
  set_fault(0, data_lane(group, 2), FAULT_STUCK0);
  pending_kind[0][spare_lane(group)] = FAULT_STUCK1;
  flow (8'h01);
  expect_cause(0, E_REPAIR_FAILED);
endtask

task automatic test_eyes();
  int lane_narrow;
  int lane_missing;
  lane_narrow = data_lane(byte_group(0), 0);
  lane_missing = data_lane(byte_group(1), 1);
  eye_low[0][READ][lane_narrow] = 20;
  eye_high[0][READ][lane_narrow] = 22;
  eye_low[0][WRITE][lane_narrow] = 30;
  eye_high[0][WRITE][lane_narrow] = 30 + ref_model.settings.min_eye - 1;
  eye_low[0][WRITE][lane_missing] = 5;
  eye_high[0][WRITE][lane_missing] = 4;
  eye_low[0][READ][lane_missing] = 0;
  eye_high[0][READ][lane_missing] = 1;
  flow (8'h01);
  expect_cause(0, E_EYE_MIN);
endtask

// the specification's worked example, at the register reset values
function automatic void check_timing_example();
  lane_reference example;
  bit one_channel[$];
  example = new(1);
  example.settings = ref_model.settings;
  example.settings.half = 8;
  example.settings.wir_length = 8;
  example.settings.tap_step = 1;
  example.response.drive = 16;
  example.response.sample = 16;
  example.response.check = 320;
  one_channel.push_back(0);
  check(example.flow_cycles(one_channel) == 30_837, $sformatf(
        "reference: example flow takes %0d WRCK cycles, the specification 30,837",
        example.flow_cycles(
            one_channel
        )
        ));
endfunction

task automatic test_step_timing();
  logic [31:0] status;
  int cycles;
  if (LANE_MAP == 0 && TAP_WIDTH == 6) check_timing_example();
  set_fault(0, data_lane(byte_group(0), 1), FAULT_STUCK0);
  for (int code = 0; code < 5; code++) step(code, 0);
  compare_channel(0);
  ref_model.hard_read(0);
  ref_model.soft_codes[0] = '0;
  run_timed(command(4), ref_model.wrapper_reset_cycles(), "WRAPPER_RESET", status);
  events++;
endtask

// drive and sample watchdogs, in a flow and in a single step
task automatic test_ack_watchdog();
  logic [31:0] status;
  int cycles;
  if (NC < 2) return;
  phy_setup[0].stall_kind = STALL_DRIVE;
  phy_setup[0].stall_at   = 3;
  ref_model.hard_read(1);
  ref_model.ict(1, '0);
  ref_model.train(1, READ);
  ref_model.train(1, WRITE);
  write_reg(CHAN_MASK, 32'h3);
  run(command(1), cycles, status);
  check(status[17] && !status[ABORTED], $sformatf("FLOW: status 0x%08h after a watchdog", status));
  expect_cause(0, E_ACK_WDOG);
  ref_model.hard_read(0);
  ref_model.causes[0][E_ACK_WDOG] = 1;
  compare_channel(1);
  check(phy_req[0].remap == '0 && !phy_req[0].drive_en, "watchdog: channel 0 left driving");
  compare_taps(0);

  phy_setup[0].stall_kind = STALL_SAMPLE;
  phy_setup[0].stall_at   = 1;
  run(command(2, 1, 0), cycles, status);
  expect_cause(0, E_ACK_WDOG);
  check(int'(device.inst) == 0, "watchdog: WIR not left in bypass");
  events++;
endtask

task automatic test_check_watchdog(int direction);
  logic [31:0] status;
  int cycles;
  flow (8'h01, 0, 0);
  phy_setup[0].stall_kind = STALL_CHECK;
  phy_setup[0].stall_at   = 5;
  run(command(2, (direction == READ) ? 3 : 4, 0), cycles, status);
  expect_cause(0, E_CHECK_WDOG);
  check(status[31:24] == 0, "watchdog: training_active left high");
  check(int'(device.inst) == 0, "watchdog: WIR not left in bypass");
  compare_taps(0);
  events++;
endtask

task automatic test_abort_sweep(int direction);
  logic [31:0] status;
  flow (8'h01, 0, 0);
  write_reg(INT_STATUS, 32'h3FF);
  write_reg(CMD, command(2, (direction == READ) ? 3 : 4, 0));
  wait_checks(0, 12);
  abort_and_wait(status);
  compare_taps(0);
  check(phy_req[0].remap == ref_model.in_force(0), "abort: remap changed");
  events++;
endtask

// abort in every step and in the program wait of a hard repair
task automatic test_abort_steps();
  logic [31:0] status;
  int cycles;
  set_fault(0, data_lane(byte_group(0), 1), FAULT_STUCK0);
  for (int code = 0; code < 5; code++) begin
    longint unsigned start;
    write_reg(CMD, command(2, code, 0));
    start = wrck_rises;
    while (wrck_rises < start + 40 + 20 * code) @(posedge clk);
    abort_and_wait(status);
    check(status[16] == 0, "abort: channel marked done");
    check(phy_req[0].remap == device_codes[0], $sformatf(
          "abort in step %0d: remap %h, device %h", code, phy_req[0].remap, device_codes[0]));
    compare_taps(0);
  end

  // a full flow, then the program wait
  flow (8'h01, 0, 0);
  ref_model.hard_repair(0);
  write_reg(ARM, KEY);
  write_reg(CMD, command(5, 0, 0));
  do read_reg(STATUS, status); while (!status[HR_PROGRAM] && status[BUSY]);
  check(status[HR_PROGRAM], "HARD_REPAIR: STATUS.HR_PROGRAM never seen");
  abort_and_wait(status);
  check(device.hard_codes[0] == ref_model.device_hard[0],
        "abort in the program wait: fuses not as planned");
  expect_cause(0, E_HR_MISMATCH, 0);

  // wrapper reset runs to its end
  reset_command = 1;
  write_reg(CMD, command(4));
  repeat (20 * half) @(posedge clk);
  abort_and_wait(status);
  reset_command = 0;
  check(device_codes[0] == phy_req[0].remap,
        "abort in WRAPPER_RESET: device codes differ from remap");
  events++;
endtask

task automatic test_program_wait(bit raw);
  logic [31:0] status;
  logic [31:0] int_status;
  int group;
  group = byte_group(2);
  set_fault(0, data_lane(group, 3), FAULT_STUCK1);
  flow (8'h01, 0, 0);
  ref_model.hard_repair(0);
  write_reg(ARM, KEY);
  write_reg(CMD, command(5, 0, 0));
  do read_reg(STATUS, status); while (!status[HR_PROGRAM] && status[BUSY]);
  check(status[HR_PROGRAM], "HARD_REPAIR: STATUS.HR_PROGRAM never seen");
  write_reg(INT_STATUS, 32'h2);
  if (raw) begin
    write_reg(CMD, command(3), 1);
    write_reg(CMD, command(4), 1);
    write_reg(CMD, command(2, 1, 0), 1);
    read_reg(INT_STATUS, int_status);
    check(int_status[1], "command in the program wait: INT_STATUS.REFUSED not set");
    wait_idle(status);
    check(!status[ABORTED], "HARD_REPAIR: aborted by a refused command");
  end else begin
    abort_and_wait(status);
  end
  check(device.hard_codes[0] == ref_model.device_hard[0], "program wait: fuses not as planned");
  check(device.program_errors == 0, "program wait: scan or reset inside the program time");
  expect_cause(0, E_HR_MISMATCH, 0);
  compare_channel(0, 0);
  events++;
endtask

task automatic test_hard_repair();
  logic [31:0] status;
  logic [31:0] int_status;
  int cycles;
  set_fault(0, data_lane(byte_group(1), 0), FAULT_OPEN);
  flow (8'h01, 0, 0);

  // unarmed, and disarmed by another write
  write_reg(INT_STATUS, 32'h3FF);
  write_reg(CMD, command(5, 0, 0), 1);
  write_reg(ARM, KEY);
  write_reg(INT_ENABLE, 32'h3FF);
  write_reg(CMD, command(5, 0, 0), 1);
  write_reg(ARM, 32'h4852_4B58);
  write_reg(CMD, command(5, 0, 0), 1);
  read_reg(INT_STATUS, int_status);
  check(int_status[1] && !int_status[0], "unarmed HARD_REPAIR: not refused");
  check(device.hard_codes[0] == '0, "unarmed HARD_REPAIR: fuses changed");

  hard_repair(0, 1);
  compare_channel(0, 0);
  // already programmed
  hard_repair(0, 0);
  // nothing to program
  if (NC > 1) hard_repair(NC - 1, 0);
  events++;
endtask

task automatic test_lr1_hard_repair_at_boot();
  int group_fused;
  int group_new;
  group_fused = byte_group(0);
  group_new = byte_group(3);
  device.hard_codes[0][group_fused] = 4'(group_size(group_fused) > 4 ? 4 : 1);
  ref_model.device_hard[0] = device.hard_codes[0];
  set_fault(0, lane_at(group_fused, int'(device.hard_codes[0][group_fused])), FAULT_STUCK0);
  reset_block();
  wait_init();
  program_registers();
  flow (8'h01);
  check(ref_model.groups[0][group_fused].outcome == 1, "reference: fused group not repaired");
  set_fault(0, data_lane(group_new, 1), FAULT_STUCK1);
  flow (8'h01);
  hard_repair(0, 1);
  check(device.hard_codes[0][group_fused] != 0 && device.hard_codes[0][group_new] != 0,
        "second hard repair: fuses lost");
  compare_channel(0, 0);
  events++;
endtask

task automatic test_lr2_two_channel_repair();
  logic [31:0] status;
  if (NC < 2) return;
  set_fault(0, data_lane(byte_group(0), 2), FAULT_STUCK0);
  set_fault(1, data_lane(byte_group(1), 3), FAULT_STUCK1);
  flow (8'h03);
  compare_channel(0, 0);
  step(1, 0);
  compare_channel(0);
endtask

task automatic test_lr2_wrapper_reset();
  logic [31:0] status;
  int resets;
  set_fault(0, data_lane(byte_group(0), 2), FAULT_STUCK0);
  flow (8'h01);
  resets = device.resets_seen;
  run_timed(command(4), ref_model.wrapper_reset_cycles(), "WRAPPER_RESET", status);
  check(device.resets_seen == resets + 1, "WRAPPER_RESET: no WRSTN pulse");
  for (int channel = 0; channel < NC; channel++) begin
    check(device_codes[channel] == phy_req[channel].remap, $sformatf(
          "WRAPPER_RESET: channel %0d device codes differ from remap", channel));
  end
  flow (8'h01);
endtask

task automatic test_lr2_reset_with_repairs();
  set_fault(0, data_lane(byte_group(0), 2), FAULT_STUCK0);
  flow (8'h01);
  reset_block();
  check(phy_req[0].remap == '0, "reset: remap kept");
  check(device.soft_codes[0] == '0, "reset: device soft codes kept");
  wait_init();
  program_registers();
  flow (8'h01);
endtask

task automatic test_lr5_sweep_with_refresh();
  int check_time;
  int refresh_time;
  check_time   = 4 * ref_model.settings.check_count + 64;
  refresh_time = 120;
  check_wdog   = check_time + 2 * refresh_time + 16;
  write_reg(CHECK_WDOG, 32'(check_wdog));
  phy_setup[0].check_time = 24'(check_time);
  phy_setup[0].refresh_interval = 24'd900;
  phy_setup[0].refresh_time = 16'(refresh_time);
  ref_model.response.check = check_time + refresh_time / 4;
  flow (8'h01);
  check(phy_refreshes[0] > 0, "refresh: no refresh let in between checks");
  check(phy_longest_check[0] <= check_time + refresh_time, $sformatf(
        "refresh: longest check %0d cycles, T_check plus tRFC is %0d",
        phy_longest_check[0],
        check_time + refresh_time
        ));
  $display("TARGET longest check %0d cycles, T_check %0d plus tRFC %0d", phy_longest_check[0],
           check_time, refresh_time);
  expect_cause(0, E_CHECK_WDOG, 0);
endtask

task automatic test_raw_scan();
  logic [31:0] status;
  logic [31:0] word;
  int length;
  codes_t planned;
  length = int'(sheet.len_repair);
  planned = '0;
  planned[byte_group(0)] = 4'd2;
  for (int index = 0; index < MAX_WDR_BITS / 32; index++) begin
    write_reg(SCAN_INDEX, 32'(index));
    write_reg(SCAN_DATA, (index == 0) ? codes_word(planned
              ) : (32 * index >= length) ? 32'hDEAD_0000 + 32'(index) : 32'h0);
  end
  write_reg(RAW_OPC, sheet.opc_soft_repair | (32'(NC - 1) << sheet.channel_pos));
  write_reg(RAW_CTRL, 32'(length) | (32'h3 << 16) | (32'(NC - 1) << 24));
  run_timed(command(3), ref_model.raw_cycles(length, 1, 1), "RAW", status);
  check(device.soft_codes[NC-1] == planned, "RAW: soft codes not scanned in");
  check(int'(device.inst) == 3, "RAW: WIR not left holding RAW_OPC");
  write_reg(SCAN_INDEX, 0);
  read_reg(SCAN_DATA, word);
  check(word == 0, $sformatf("RAW: shifted out 0x%08h, device held zeros", word));
  // again, shifting the codes back out
  write_reg(SCAN_DATA, 0);
  run(command(3), length, status);
  read_reg(SCAN_DATA, word);
  check((word & ((32'd1 << (CODE_WIDTH * num_groups())) - 1)) == codes_word(planned), $sformatf(
        "RAW: shifted out 0x%08h", word));
  ref_model.soft_codes[NC-1] = '0;
  events++;
endtask

task automatic test_reset_mid(bit sweep);
  logic [31:0] status;
  set_fault(0, data_lane(byte_group(0), 2), FAULT_STUCK0);
  write_reg(CHAN_MASK, 32'h1);
  write_reg(CMD, command(1));
  if (sweep) wait (phy_req[0].training_active);
  else begin
    wait (wsp.shift_wr && !wsp.select_wir);
    repeat (7) @(posedge clk);
  end
  repeat (50) @(posedge clk);
  reset_block();
  check(phy_req[0].remap == '0 && !phy_req[0].training_active, "reset: PHY port not cleared");
  check(int'(device.inst) == 0 && device.soft_codes[0] == '0, "reset: wrapper not reset");
  read_reg(STATUS, status);
  check(status[INIT] && status[BUSY], "reset: RAM initialization not running");
  wait_init();
  program_registers();
  compare_taps(0);
  flow (8'h01);
endtask

task automatic test_command_after_reset();
  logic [31:0] status;
  logic [31:0] int_status;
  bit error;
  @(negedge clk);
  rst_n = 1'b0;
  repeat (3) @(negedge clk);
  // the set-up phase is the first cycle with rst_n high
  rst_n = 1'b1;
  ref_model.reset();
  apb(1, CMD, command(1), status, error, 1);
  check(error, "command in the first cycle after reset: not refused");
  read_reg(INT_STATUS, int_status);
  check(int_status[1], "command in the first cycle after reset: INT_STATUS.REFUSED not set");
  write_reg(CMD, command(6));
  read_reg(STATUS, status);
  check(status[INIT] && !status[ABORTING], "ABORT in INIT: had an effect");
  read_reg(CMD, status);
  check(status[3:0] == 6, $sformatf("CMD reads 0x%08h after an ABORT in INIT", status));
  wait_init();
  program_registers();
  flow (8'h01);
endtask

// one register of the access test
typedef struct {
  logic [11:0] address;
  logic [31:0] mask;
  logic [31:0] reset;
  bit locked;
} field_t;

task automatic test_registers();
  logic [31:0] value;
  logic [31:0] status;
  logic [31:0] config_value;
  field_t fields[$];
  int cycles;
  // reset values after INIT
  reset_block();
  read_reg(ID, value);
  check(value == 32'h5448_4C01, $sformatf("ID 0x%08h", value));
  config_value = 32'(NC) | (32'(TAP_WIDTH) << 4) | (32'(LANE_MAP) << 8) | (32'(MAX_WDR_BITS) << 16);
  read_reg(CONFIG, value);
  check(value == config_value, $sformatf("CONFIG 0x%08h, expected 0x%08h", value, config_value));
  read_reg(STATUS, value);
  check(value == 32'h3, $sformatf("STATUS after reset 0x%08h", value));
  wait_init();
  fields = '{
      '{WRCK_HALF, 32'hFF, 32'h8, 1},
      '{CHAN_MASK, 32'(all_channels()), 32'(all_channels()), 1},
      '{WIR_CFG, 32'h0007_1F3F, 32'h0003_0508, 1},
      '{OPC_BYPASS, '1, 0, 1},
      '{OPC_BND_CAPTURE, '1, 0, 1},
      '{OPC_BND_DRIVE, '1, 0, 1},
      '{OPC_SOFT_REPAIR, '1, 0, 1},
      '{OPC_HARD_REPAIR, '1, 0, 1},
      '{OPC_READ_PATTERN, '1, 0, 1},
      '{OPC_STICKY, '1, 0, 1},
      '{LEN_BND, 32'hFFF, 32'(map.bnd_length), 1},
      '{LEN_REPAIR, 32'hFFF, 32'(map.repair_length), 1},
      '{LEN_SEED, 32'hFFF, 32'h20, 1},
      '{LEN_STICKY, 32'hFFF, 32'(map.sticky_length), 1},
      '{READ_SEED, '1, 0, 1},
      '{HR_WAIT, 32'hFF_FFFF, 32'h1000, 1},
      '{TRAIN_CFG, 32'h0101_FFFF, 32'h801, 1},
      '{CHECK_COUNT, 32'hFFFF, 32'h40, 1},
      '{ACK_WDOG, 32'hF_FFFF, 32'h1000, 1},
      '{CHECK_WDOG, 32'hFF_FFFF, 32'h1_0000, 1},
      '{RAW_OPC, '1, 0, 1},
      '{RAW_CTRL, 32'h0703_0FFF, 32'h20, 1},
      '{SCAN_INDEX, 32'h3F, 0, 0},
      '{GROUP_SEL, 32'h1F07, 0, 0},
      '{INT_ENABLE, 32'h3FF, 0, 0}
  };
  if (LANE_MAP == 1) fields[13].reset = 32'h5;
  foreach (fields[i]) begin
    read_reg(fields[i].address, value);
    check(value == fields[i].reset, $sformatf(
          "register 0x%03h resets to 0x%08h, spec 0x%08h", fields[i].address, value, fields[i].reset
          ));
  end
  for (int address = 12'h0AC; address <= 12'h0B4; address += 4) begin
    read_reg(12'(address), value);
    check(value == 0, $sformatf("register 0x%03h resets to 0x%08h", address, value));
  end
  for (int channel = 0; channel < 8; channel++) begin
    read_reg(ERR_CAUSE0 + 12'(4 * channel), value);
    check(value == 0, $sformatf("ERR_CAUSE%0d resets to 0x%08h", channel, value));
  end
  foreach (fields[i]) begin
    logic [31:0] pattern;
    pattern = 32'hA5A5_5A5A ^ (32'(i) * 32'h0101_0101);
    write_reg(fields[i].address, pattern);
    read_reg(fields[i].address, value);
    if (fields[i].address inside {WRCK_HALF, WIR_CFG, LEN_BND, LEN_REPAIR, LEN_SEED, LEN_STICKY,
                                  HR_WAIT, TRAIN_CFG, CHECK_COUNT, RAW_CTRL})
      continue;
    check(value == (pattern & fields[i].mask), $sformatf(
          "register 0x%03h: wrote 0x%08h, read 0x%08h", fields[i].address, pattern, value));
  end

  // limits
  write_reg(WRCK_HALF, 0);
  read_reg(WRCK_HALF, value);
  check(value == 4, $sformatf("WRCK_HALF 0 stored as %0d", value));
  write_reg(WIR_CFG, 32'h0007_003F);
  read_reg(WIR_CFG, value);
  check(value == 32'h0003_0020, $sformatf("WIR_CFG over its limits stored as 0x%08h", value));
  write_reg(LEN_BND, 0);
  read_reg(LEN_BND, value);
  check(value == 1, $sformatf("LEN_BND 0 stored as %0d", value));
  write_reg(LEN_BND, 32'hFFF);
  read_reg(LEN_BND, value);
  check(value == 32'(MAX_WDR_BITS) || MAX_WDR_BITS > 4095, $sformatf(
        "LEN_BND 4095 stored as %0d", value));
  write_reg(HR_WAIT, 0);
  read_reg(HR_WAIT, value);
  check(value == 1, $sformatf("HR_WAIT 0 stored as %0d", value));
  write_reg(TRAIN_CFG, 0);
  read_reg(TRAIN_CFG, value);
  check(value[7:0] == 1, $sformatf("TRAIN_CFG.STEP 0 stored as %0d", value[7:0]));
  write_reg(CHECK_COUNT, 0);
  read_reg(CHECK_COUNT, value);
  check(value == 1, $sformatf("CHECK_COUNT 0 stored as %0d", value));
  write_reg(ACK_WDOG, 0);
  read_reg(ACK_WDOG, value);
  check(value == 1, $sformatf("ACK_WDOG 0 stored as %0d", value));
  write_reg(CHECK_WDOG, 0);
  read_reg(CHECK_WDOG, value);
  check(value == 1, $sformatf("CHECK_WDOG 0 stored as %0d", value));
  write_reg(RAW_CTRL, 0);
  read_reg(RAW_CTRL, value);
  check(value == 1, $sformatf("RAW_CTRL.LEN 0 stored as %0d", value));

  // read-only, write-only, unmapped and misaligned
  write_reg(ID, 0);
  read_reg(ID, value);
  check(value == 32'h5448_4C01, "ID: write took effect");
  write_reg(STATUS, '1);
  write_reg(ARM, KEY);
  read_reg(ARM, value);
  check(value == 0, "ARM: reads a value");
  read_reg(12'h01C, value, 1);
  check(value == 0, "unmapped read: not zero");
  write_reg(12'h0B8, '1, 1);
  write_reg(12'hFFC, '1, 1);
  read_reg(12'h009, value, 1);
  write_reg(12'h046, 32'h0, 1);
  read_reg(CHAN_MASK, value);
  check(value == ((32'hA5A5_5A5A ^ 32'h0101_0101) & 32'(all_channels())),
        "misaligned write took effect");

  // lock while busy
  start_test_settings();
  write_reg(CHAN_MASK, 32'h1);
  write_reg(INT_STATUS, 32'h3FF);
  write_reg(CMD, command(1));
  foreach (fields[i]) begin
    logic [31:0] old_value;
    if (!fields[i].locked) continue;
    read_reg(fields[i].address, old_value);
    write_reg(fields[i].address, ~old_value, 1);
    read_reg(fields[i].address, value);
    check(value == old_value, $sformatf(
          "locked register 0x%03h changed while busy", fields[i].address));
  end
  write_reg(LANE_SEL, 32'h100, 1);
  read_reg(SCAN_DATA, value, 1);
  write_reg(SCAN_DATA, 0, 1);
  write_reg(CMD, command(4), 1);
  read_reg(INT_STATUS, value);
  check(value[1], "command while busy: INT_STATUS.REFUSED not set");
  write_reg(INT_STATUS, 32'h2);
  read_reg(INT_STATUS, value);
  check(!value[1], "INT_STATUS: write one does not clear");
  read_reg(CMD, value);
  check(value[3:0] == 1, $sformatf("CMD reads 0x%08h, not the accepted FLOW", value));
  wait_idle(status);
  read_reg(INT_STATUS, value);
  check(value[0], "INT_STATUS.DONE not set");
  repeat (2) @(posedge clk);
  check(irq, "irq low with DONE enabled");
  write_reg(INT_ENABLE, 0);
  repeat (2) @(posedge clk);
  check(!irq, "irq high with every source disabled");
  events++;
endtask

task automatic start_test_settings();
  program_registers();
endtask

task automatic test_random();
  logic [7:0] mask;
  fault_e kinds[3] = '{FAULT_STUCK0, FAULT_STUCK1, FAULT_OPEN};
  // at most three channels, to keep the run short
  mask = 8'(1 << $urandom_range(0, NC - 1)) | 8'(1 << $urandom_range(0, NC - 1)) |
      8'(1 << $urandom_range(0, NC - 1));
  // another WRCK speed and WIR layout
  sheet.wir_length = 6'(8 + $urandom_range(0, 8));
  sheet.channel_pos = 5'(5 + $urandom_range(0, int'(sheet.wir_length) - 8));
  ref_model.settings.wir_length = int'(sheet.wir_length);
  ref_model.settings.half = 4 + $urandom_range(0, 3);
  half = ref_model.settings.half;
  wso_delay = half - 1;
  program_registers();
  // acknowledges from the first cycle of a request on
  ref_model.response.drive  = $urandom_range(0, 4);
  ref_model.response.sample = $urandom_range(0, 4);
  for (int channel = 0; channel < NC; channel++) begin
    phy_setup[channel].drive_time  = 16'(ref_model.response.drive);
    phy_setup[channel].sample_time = 16'(ref_model.response.sample);
  end
  for (int channel = 0; channel < NC; channel++) begin
    int faults;
    faults = $urandom_range(0, 3);
    for (int i = 0; i < faults; i++) begin
      int pin;
      pin = $urandom_range(0, num_lanes() - 1);
      if ($urandom_range(0, 3) == 0) add_short(channel, pin, $urandom_range(0, num_lanes() - 1));
      else set_fault(channel, pin, kinds[$urandom_range(0, 2)]);
    end
  end
  for (int channel = 0; channel < NC; channel++) begin
    for (int pin = 0; pin < MAX_LANES; pin++) begin
      if (short_partner[channel][pin] == pin) short_partner[channel][pin] = -1;
    end
  end
  flow (mask);
endtask

task automatic run_test(string name, output bit known);
  known = 1;
  start_test();
  case (name)
    "lane_no_fault": test_no_fault();
    "lane_random_state": flow (8'h01);
    "lane_fault_per_group": test_fault_per_group();
    "lane_two_faults_in_group": test_two_faults();
    "lane_faulty_spare": test_faulty_spare();
    "lane_spare_with_data_lane": test_spare_with_data_lane();
    "lane_shorts_across_groups": test_shorts_across_groups();
    "lane_fault_after_remap": test_fault_after_remap();
    "lane_narrow_and_missing_eyes": test_eyes();
    "lane_step_timing": test_step_timing();
    "lane_ack_watchdog": test_ack_watchdog();
    "lane_abort_steps": test_abort_steps();
    "lane_hard_repair": test_hard_repair();
    "lane_raw_scan": test_raw_scan();
    "lane_reset_mid_scan": test_reset_mid(0);
    "lane_reset_mid_sweep": test_reset_mid(1);
    "lane_command_after_reset": test_command_after_reset();
    "lane_registers": test_registers();
    "lane_random": test_random();
    "lane_lr1_hard_repair_at_boot": test_lr1_hard_repair_at_boot();
    "lane_lr2_two_channel_repair": test_lr2_two_channel_repair();
    "lane_lr2_wrapper_reset_between_flows": test_lr2_wrapper_reset();
    "lane_lr2_reset_with_repairs": test_lr2_reset_with_repairs();
    "lane_lr3_abort_read_sweep": test_abort_sweep(READ);
    "lane_lr3_abort_write_sweep": test_abort_sweep(WRITE);
    "lane_lr3_check_watchdog_read": test_check_watchdog(READ);
    "lane_lr3_check_watchdog_write": test_check_watchdog(WRITE);
    "lane_lr4_abort_in_program_wait": test_program_wait(0);
    "lane_lr4_raw_scan_in_program_wait": test_program_wait(1);
    "lane_lr5_sweep_with_refresh": test_lr5_sweep_with_refresh();
    default: known = 0;
  endcase
endtask
