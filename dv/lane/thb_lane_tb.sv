module thb_lane_tb;
  import thb_lane_pkg::*;
  import thb_lane_env_pkg::*;
  import thb_lane_ref_pkg::*;

  parameter int unsigned NUM_CHANNELS = 8;
  parameter int unsigned MAX_WDR_BITS = 512;
  parameter int unsigned TAP_WIDTH = 6;
  parameter int unsigned LANE_MAP = 0;

  localparam int unsigned NC = NUM_CHANNELS;
  localparam longint unsigned TIMEOUT_CYCLES = 64'd60_000_000;

  // register offsets
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CONFIG = 12'h004;
  localparam logic [11:0] CMD = 12'h008;
  localparam logic [11:0] STATUS = 12'h00C;
  localparam logic [11:0] INT_STATUS = 12'h010;
  localparam logic [11:0] INT_ENABLE = 12'h014;
  localparam logic [11:0] ARM = 12'h018;
  localparam logic [11:0] ERR_CAUSE0 = 12'h020;
  localparam logic [11:0] WRCK_HALF = 12'h040;
  localparam logic [11:0] CHAN_MASK = 12'h044;
  localparam logic [11:0] WIR_CFG = 12'h048;
  localparam logic [11:0] OPC_BYPASS = 12'h04C;
  localparam logic [11:0] OPC_BND_CAPTURE = 12'h050;
  localparam logic [11:0] OPC_BND_DRIVE = 12'h054;
  localparam logic [11:0] OPC_SOFT_REPAIR = 12'h058;
  localparam logic [11:0] OPC_HARD_REPAIR = 12'h05C;
  localparam logic [11:0] OPC_READ_PATTERN = 12'h060;
  localparam logic [11:0] OPC_STICKY = 12'h064;
  localparam logic [11:0] LEN_BND = 12'h068;
  localparam logic [11:0] LEN_REPAIR = 12'h06C;
  localparam logic [11:0] LEN_SEED = 12'h070;
  localparam logic [11:0] LEN_STICKY = 12'h074;
  localparam logic [11:0] READ_SEED = 12'h078;
  localparam logic [11:0] HR_WAIT = 12'h07C;
  localparam logic [11:0] TRAIN_CFG = 12'h080;
  localparam logic [11:0] CHECK_COUNT = 12'h084;
  localparam logic [11:0] ACK_WDOG = 12'h088;
  localparam logic [11:0] CHECK_WDOG = 12'h08C;
  localparam logic [11:0] RAW_OPC = 12'h090;
  localparam logic [11:0] RAW_CTRL = 12'h094;
  localparam logic [11:0] SCAN_INDEX = 12'h098;
  localparam logic [11:0] SCAN_DATA = 12'h09C;
  localparam logic [11:0] GROUP_SEL = 12'h0A0;
  localparam logic [11:0] GROUP_RESULT = 12'h0A4;
  localparam logic [11:0] LANE_SEL = 12'h0A8;
  localparam logic [11:0] LANE_RESULT0 = 12'h0AC;
  localparam logic [11:0] LANE_RESULT1 = 12'h0B0;
  localparam logic [11:0] LANE_RESULT2 = 12'h0B4;

  localparam logic [31:0] KEY = 32'h4852_4B59;

  // status bits
  localparam int BUSY = 0;
  localparam int INIT = 1;
  localparam int ARMED = 2;
  localparam int HR_PROGRAM = 3;
  localparam int ABORTING = 4;
  localparam int ABORTED = 5;

  // error causes
  localparam int E_UNREPAIRABLE = 2;
  localparam int E_REPAIR_FAILED = 3;
  localparam int E_NO_SPARE = 4;
  localparam int E_EYE_MIN = 5;
  localparam int E_HR_REFUSED = 6;
  localparam int E_HR_MISMATCH = 7;
  localparam int E_ACK_WDOG = 8;
  localparam int E_CHECK_WDOG = 9;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  thb_lane_apb_req_t apb_req;
  thb_lane_apb_rsp_t apb_rsp;
  thb_lane_wsp_t wsp;
  logic wso;
  thb_lane_phy_req_t [NC-1:0] phy_req;
  thb_lane_phy_rsp_t [NC-1:0] phy_rsp;
  logic irq;

  sheet_t sheet;
  int wso_delay;
  lanes_t [NC-1:0] to_driven;
  lanes_t [NC-1:0] from_driven;
  codes_t [NC-1:0] device_codes;
  logic [NC-1:0] read_ready;
  logic [NC-1:0] write_strobe;
  lanes_t [NC-1:0] write_pass;
  phy_setup_t phy_setup[NC];
  logic [7:0] reset_tap[NC];
  int half;
  int ack_wdog;
  int check_wdog;
  logic reset_command;

  always #5 clk = ~clk;

  thb_lane_top #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_WDR_BITS(MAX_WDR_BITS),
      .TAP_WIDTH   (TAP_WIDTH),
      .LANE_MAP    (LANE_MAP)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp),
      .wsp    (wsp),
      .wso    (wso),
      .phy_req(phy_req),
      .phy_rsp(phy_rsp),
      .irq    (irq)
  );

  thb_lane_wrapper_model #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) device (
      .clk         (clk),
      .wsp         (wsp),
      .wso         (wso),
      .sheet       (sheet),
      .wso_delay   (wso_delay),
      .to_driven   (to_driven),
      .from_driven (from_driven),
      .codes       (device_codes),
      .read_ready  (read_ready),
      .write_strobe(write_strobe),
      .write_pass  (write_pass)
  );

  for (genvar channel = 0; channel < NC; channel++) begin : g_phy
    thb_lane_phy_model #(
        .CHANNEL(channel)
    ) phy (
        .clk         (clk),
        .rst_n       (rst_n),
        .req         (phy_req[channel]),
        .rsp         (phy_rsp[channel]),
        .setup       (phy_setup[channel]),
        .reset_tap   (reset_tap[channel]),
        .device_codes(device_codes[channel]),
        .read_ready  (read_ready[channel]),
        .from_driven (from_driven[channel]),
        .to_driven   (to_driven[channel]),
        .write_strobe(write_strobe[channel]),
        .write_pass  (write_pass[channel])
    );
  end

  thb_lane_port_checker #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) port_checker (
      .clk          (clk),
      .rst_n        (rst_n),
      .wsp          (wsp),
      .phy_req      (phy_req),
      .phy_rsp      (phy_rsp),
      .sheet        (sheet),
      .half         (half),
      .ack_wdog     (ack_wdog),
      .check_wdog   (check_wdog),
      .reset_command(reset_command)
  );

  lane_reference ref_model;
  string test_name;
  int events;
  longint unsigned cycle;
  longint unsigned wrck_rises;

  always @(posedge clk) cycle <= cycle + 1;
  always @(posedge wsp.wrck) wrck_rises <= wrck_rises + 1;

  // APB

  // driven and sampled at the falling edge, away from the design's clock edge
  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit error, input bit at_once = 0);
    int waits;
    if (!at_once) @(negedge clk);
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = address;
    apb_req.pwdata  = wdata;
    apb_req.pstrb   = 4'($urandom);
    apb_req.pprot   = 3'($urandom);
    @(negedge clk);
    apb_req.penable = 1'b1;
    waits = 0;
    do begin
      @(negedge clk);
      waits++;
    end while (!apb_rsp.pready && waits < 8);
    rdata = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    check(waits == 1, $sformatf("apb: access to 0x%03h took %0d wait states", address, waits));
    @(negedge clk);
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic write_reg(logic [11:0] address, logic [31:0] value, bit expect_error = 0);
    logic [31:0] unused;
    bit error;
    apb(1, address, value, unused, error);
    check(error == expect_error, $sformatf(
          "apb: write 0x%08h to 0x%03h answered pslverr %0b", value, address, error));
  endtask

  task automatic read_reg(logic [11:0] address, output logic [31:0] value,
                          input bit expect_error = 0);
    bit error;
    apb(0, address, '0, value, error);
    check(error == expect_error, $sformatf(
          "apb: read of 0x%03h answered pslverr %0b", address, error));
  endtask

  // set-up

  function automatic void default_sheet();
    sheet = '0;
    sheet.wir_length = 8;
    sheet.channel_pos = 5;
    sheet.channel_width = 3;
    sheet.opc_bypass = 32'h1F;
    sheet.opc_bnd_capture = 32'h01;
    sheet.opc_bnd_drive = 32'h02;
    sheet.opc_soft_repair = 32'h03;
    sheet.opc_hard_repair = 32'h04;
    sheet.opc_read_pattern = 32'h05;
    sheet.opc_sticky = 32'h06;
    sheet.len_bnd = map.bnd_length;
    sheet.len_repair = map.repair_length;
    sheet.len_seed = 12'd32;
    sheet.len_sticky = map.sticky_length;
    sheet.read_seed = 32'hA5C3_1E0F;
    sheet.program_time = 24'd300;
  endfunction

  function automatic void default_settings();
    ref_model.settings.half = 4;
    ref_model.settings.wir_length = int'(sheet.wir_length);
    ref_model.settings.len_bnd = int'(sheet.len_bnd);
    ref_model.settings.len_repair = int'(sheet.len_repair);
    ref_model.settings.len_seed = int'(sheet.len_seed);
    ref_model.settings.len_sticky = int'(sheet.len_sticky);
    ref_model.settings.hr_wait = int'(sheet.program_time);
    ref_model.settings.tap_step = (TAP_WIDTH > 5) ? 4 : 1;
    ref_model.settings.min_eye = 8;
    ref_model.settings.check_count = 8;
    ref_model.response.drive = 3;
    ref_model.response.sample = 2;
    ref_model.response.check = 40;
    half = ref_model.settings.half;
    ack_wdog = 200;
    check_wdog = 2000;
    for (int channel = 0; channel < NC; channel++) begin
      phy_setup[channel] = '0;
      phy_setup[channel].drive_time = 16'(ref_model.response.drive);
      phy_setup[channel].sample_time = 16'(ref_model.response.sample);
      phy_setup[channel].check_time = 24'(ref_model.response.check);
    end
  endfunction

  task automatic program_registers();
    write_reg(WRCK_HALF, 32'(ref_model.settings.half));
    write_reg(WIR_CFG, {13'b0, sheet.channel_width, 3'b0, sheet.channel_pos, 2'b0, sheet.wir_length
              });
    write_reg(OPC_BYPASS, sheet.opc_bypass);
    write_reg(OPC_BND_CAPTURE, sheet.opc_bnd_capture);
    write_reg(OPC_BND_DRIVE, sheet.opc_bnd_drive);
    write_reg(OPC_SOFT_REPAIR, sheet.opc_soft_repair);
    write_reg(OPC_HARD_REPAIR, sheet.opc_hard_repair);
    write_reg(OPC_READ_PATTERN, sheet.opc_read_pattern);
    write_reg(OPC_STICKY, sheet.opc_sticky);
    write_reg(LEN_BND, 32'(ref_model.settings.len_bnd));
    write_reg(LEN_REPAIR, 32'(ref_model.settings.len_repair));
    write_reg(LEN_SEED, 32'(ref_model.settings.len_seed));
    write_reg(LEN_STICKY, 32'(ref_model.settings.len_sticky));
    write_reg(READ_SEED, sheet.read_seed);
    write_reg(HR_WAIT, 32'(ref_model.settings.hr_wait));
    write_reg(TRAIN_CFG, 32'(ref_model.settings.tap_step) | (32'(ref_model.settings.min_eye) << 8));
    write_reg(CHECK_COUNT, 32'(ref_model.settings.check_count));
    write_reg(ACK_WDOG, 32'(ack_wdog));
    write_reg(CHECK_WDOG, 32'(check_wdog));
    write_reg(INT_ENABLE, 32'h3FF);
  endtask

  // eyes that pass in the middle of the tap range
  function automatic void random_eyes();
    int taps;
    taps = 1 << TAP_WIDTH;
    for (int channel = 0; channel < NC; channel++) begin
      for (int pin = 0; pin < MAX_LANES; pin++) begin
        for (int direction = 0; direction < 2; direction++) begin
          int low;
          int width;
          low = taps / 8 + int'($urandom_range(0, taps / 4));
          width = taps / 4 + int'($urandom_range(0, taps / 4));
          eye_low[channel][direction][pin] = low;
          eye_high[channel][direction][pin] = (low + width >= taps) ? taps - 1 : low + width;
        end
      end
    end
  endfunction

  task automatic wait_init();
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      repeat (32) @(posedge clk);
      read_reg(STATUS, status);
      polls++;
    end while (status[INIT] && polls < 1000);
    check(!status[INIT] && !status[BUSY], "status: RAM initialization never ended");
  endtask

  task automatic reset_block(int cycles = 5);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    ref_model.reset();
  endtask

  task automatic start_test();
    map = lane_map(thb_lane_map_sel_e'(LANE_MAP));
    num_channels = NC;
    tap_width = TAP_WIDTH;
    clear_faults();
    random_eyes();
    ref_model = new(NC);
    default_sheet();
    default_settings();
    for (int channel = 0; channel < NC; channel++) begin
      reset_tap[channel] = 8'((channel * 3 + 5) % (1 << TAP_WIDTH));
      ref_model.reset_tap[channel] = int'(reset_tap[channel]);
    end
    wso_delay = half - 1;
    reset_command = 0;
    apb_req = '0;
    reset_block();
    wait_init();
    program_registers();
  endtask

  // commands

  task automatic wait_idle(output logic [31:0] status, input int poll = 64);
    longint unsigned start;
    start = cycle;
    do begin
      repeat (poll) @(posedge clk);
      read_reg(STATUS, status);
    end while (status[BUSY] && cycle - start < TIMEOUT_CYCLES);
    check(!status[BUSY], "status: command never ended");
  endtask

  function automatic logic [31:0] command(int code, int step = 0, int channel = 0);
    return 32'(code) | (32'(step) << 4) | (32'(channel) << 8);
  endfunction

  // runs one command to its end, returns its WRCK cycles
  task automatic run(input logic [31:0] value, output int wrck_cycles, output logic [31:0] status);
    logic [31:0] int_status;
    longint unsigned rises_before;
    // a write between the arm key and the command would disarm it
    if (value[3:0] != 4'd5) write_reg(INT_STATUS, 32'h3FF);
    rises_before  = wrck_rises;
    reset_command = value[3:0] == 4'd4;
    write_reg(CMD, value);
    wait_idle(status);
    reset_command = 0;
    wrck_cycles   = int'(wrck_rises - rises_before);
    read_reg(INT_STATUS, int_status);
    check(int_status[0], $sformatf("command 0x%0h ended without INT_STATUS.DONE", value));
  endtask

  task automatic run_timed(input logic [31:0] value, input int expected, input string what,
                           output logic [31:0] status);
    int cycles;
    run(value, cycles, status);
    check(cycles * 100 <= expected * 105 && cycles * 100 >= expected * 95, $sformatf(
          "%s took %0d WRCK cycles, reference %0d", what, cycles, expected));
    $display("TIMING %s: %0d WRCK cycles, reference %0d", what, cycles, expected);
  endtask

  function automatic void set_fault(int channel, int pin, fault_e kind);
    fault_kind[channel][pin] = kind;
  endfunction

  // comparisons with the reference

  task automatic compare_channel(int channel, bit lanes_too = 1);
    logic [31:0] value;
    codes_t codes;
    codes = ref_model.in_force(channel);
    check(phy_req[channel].remap == codes, $sformatf(
          "channel %0d: remap %h, reference %h", channel, phy_req[channel].remap, codes));
    check(device_codes[channel] == codes, $sformatf(
          "channel %0d: device codes %h, reference %h", channel, device_codes[channel], codes));
    read_reg(ERR_CAUSE0 + 12'(4 * channel), value);
    check(
        (value[9:2] & ~ref_model.dont_care[channel]) ==
              (ref_model.causes[channel] & ~ref_model.dont_care[channel]),
        $sformatf(
        "channel %0d: ERR_CAUSE 0x%03h, reference 0x%03h",
        channel,
        value,
        {
          ref_model.causes[channel], 2'b0
        }
        ));
    for (int group = 0; group < num_groups(); group++) begin
      group_result_t expect_group;
      expect_group = ref_model.groups[channel][group];
      write_reg(GROUP_SEL, 32'(channel) | (32'(group) << 8));
      read_reg(GROUP_RESULT, value);
      check(
          int'(value[1:0]) == expect_group.outcome && value[7:4] == codes[group] &&
                int'(value[11:8]) == expect_group.hard_codes && int'(value[15:12]) == expect_group.soft_codes &&
                int'(value[17:16]) == expect_group.fail_count &&
                value[20] == expect_group.no_spare && int'(value[27:24]) == expect_group.candidate,
          $sformatf(
          {
            "channel %0d group %0d: GROUP_RESULT 0x%08h, reference outcome %0d ",
            "code %0d hard %0d soft %0d fails %0d no_spare %0d candidate %0d"
          },
          channel,
          group,
          value,
          expect_group.outcome,
          codes[group],
          expect_group.hard_codes,
          expect_group.soft_codes,
          expect_group.fail_count,
          expect_group.no_spare,
          expect_group.candidate
          ));
    end
    if (!lanes_too) return;
    for (int lane = 0; lane < num_lanes(); lane++) begin
      lane_result_t expect_lane;
      logic [31:0] result0, result1, result2;
      expect_lane = ref_model.lanes[channel][lane];
      write_reg(LANE_SEL, 32'(channel) | (32'(lane) << 8));
      read_reg(LANE_RESULT0, result0);
      read_reg(LANE_RESULT1, result1);
      read_reg(LANE_RESULT2, result2);
      check(result0[0] == expect_lane.fail_to && result0[1] == expect_lane.fail_from, $sformatf(
            "channel %0d lane %0d: fail to/from %0b%0b, reference %0b%0b",
            channel,
            lane,
            result0[0],
            result0[1],
            expect_lane.fail_to,
            expect_lane.fail_from
            ));
      for (int direction = 0; direction < 2; direction++) begin
        int tap_seen;
        int tap_phy;
        logic [31:0] eye;
        bit fail_seen;
        tap_seen = int'((direction == READ) ? result0[15:8] : result0[23:16]);
        fail_seen = result0[2+direction];
        eye = (direction == READ) ? result1 : result2;
        tap_phy = phy_tap[channel][direction][lane];
        check(
            tap_seen - expect_lane.tap[direction] <= ref_model.settings.tap_step &&
                  expect_lane.tap[direction] - tap_seen <= ref_model.settings.tap_step,
            $sformatf(
            "channel %0d lane %0d dir %0d: tap %0d, reference %0d",
            channel,
            lane,
            direction,
            tap_seen,
            expect_lane.tap[direction]
            ));
        check(tap_phy == tap_seen, $sformatf(
              "channel %0d lane %0d dir %0d: PHY tap %0d, result %0d",
              channel,
              lane,
              direction,
              tap_phy,
              tap_seen
              ));
        if (expect_lane.trained[direction]) begin
          check(
              fail_seen == expect_lane.train_fail[direction] &&
                    int'(eye[7:0]) == expect_lane.eye_start[direction] &&
                    int'(eye[24:16]) == expect_lane.eye_length[direction],
              $sformatf(
              {
                "channel %0d lane %0d dir %0d: train fail %0b eye %0d+%0d, ",
                "reference %0b %0d+%0d"
              },
              channel,
              lane,
              direction,
              fail_seen,
              eye[7:0],
              eye[24:16],
              expect_lane.train_fail[direction],
              expect_lane.eye_start[direction],
              expect_lane.eye_length[direction]
              ));
        end
      end
    end
  endtask

  task automatic expect_cause(int channel, int cause, bit value = 1);
    logic [31:0] causes;
    read_reg(ERR_CAUSE0 + 12'(4 * channel), causes);
    check(causes[cause] == value, $sformatf(
          "channel %0d: cause bit %0d is %0b", channel, cause, causes[cause]));
  endtask

  `include "thb_lane_tests.svh"

  // a falling edge at power-up, so that the asynchronous reset acts before the first clock
  initial #1 rst_n = 1'b0;

  initial begin
    bit known;
    cycle = 0;
    wrck_rises = 0;
    errors = 0;
    checks = 0;
    events = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "lane_no_fault";
    $display("running %s, %0d channels, MAX_WDR_BITS %0d, TAP_WIDTH %0d, map %0d", test_name, NC,
             MAX_WDR_BITS, TAP_WIDTH, LANE_MAP);
    run_test(test_name, known);
    if (!known) fail($sformatf("no test %s", test_name));
    check(device.program_errors == 0 || test_name == "lane_reset_in_program_wait",
          "wrapper: fuse program time broken");
    $display("%0d checks, %0d errors, %0d events", checks, errors, events);
    if (errors == 0 && events > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

  initial begin
    wait (cycle == TIMEOUT_CYCLES);
    $error("TEST FAILED: timeout");
    $finish;
  end

endmodule
