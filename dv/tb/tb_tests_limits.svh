// counts at their saturation and timing registers at unusual orders

// CE_COUNT saturates at 0xFFFF and holds there
task test_ce_count_saturation();
  localparam int Lines = 16;
  localparam int PerLine = 2 * CODEWORDS_PER_ATOM;
  localparam int Below = 65535 / PerLine;
  longint unsigned base;
  longint unsigned address;
  bit [63:0] flips;
  bit [31:0] value;
  start(1'b1);
  base = line_address(1'b0, 5, 77, 0);
  prefill_lines(base, Lines);

  // one flipped bit in every codeword of the lines
  for (int line = 0; line < Lines; line++) begin
    for (int atom = 0; atom < 2; atom++) begin
      for (int codeword = 0; codeword < CODEWORDS_PER_ATOM; codeword++) begin
        address = base + 64 * line + 32 * atom + 8 * codeword;
        flips   = random_flips(1);
        device.flip(device_key(address), codeword_mask(codeword, flips));
        model.add_fault(address, FAULT_SINGLE, flips);
      end
    end
  end

  // just below the limit
  for (int i = 0; i < Below; i++) begin
    read_line(base + 64 * (i % Lines), i);
    while (ar_queue.size() > 8) @(posedge vif.clk);
  end
  wait_idle(200000, "reads below the CE_COUNT limit");
  expect_register(REG_CE_COUNT, 32'(Below * PerLine), "CE_COUNT below its limit");

  // across the limit, then on past it
  for (int i = 0; i < 2 * Lines; i++) read_line(base + 64 * (i % Lines), i);
  wait_idle(20000, "reads across the CE_COUNT limit");
  expect_register(REG_CE_COUNT, 32'h0000_FFFF, "CE_COUNT past its limit");
  for (int i = 0; i < Lines; i++) read_line(base + 64 * i, i);
  wait_idle(20000, "reads at the CE_COUNT limit");
  expect_register(REG_CE_COUNT, 32'h0000_FFFF, "CE_COUNT held at its limit");
  reg_read(REG_INT_STATUS, value);
  expect_true(value[IRQ_CE], $sformatf("INT_STATUS %h after corrected reads", value));
  expect_register(REG_UE_COUNT, 32'd0, "UE_COUNT with single-bit faults only");
endtask

// power-down after the largest PD_IDLE, with refresh off so that no debt restarts the count
task test_pd_idle_max();
  longint unsigned idle_from;
  longint unsigned entered;
  default_settings();
  refresh_enable = 1'b0;
  pd_enable = 1'b1;
  pd_idle = 65535;
  apply_reset(10);
  initialize();
  prefill_lines(line_address(1'b1, 2, 40, 0), 2);

  // The count starts at the last R beat, which the bench sees a cycle or two late.
  read_line(line_address(1'b1, 2, 40, 0), 2);
  wait_idle(4000, "read before the idle time");
  idle_from = cycle;
  while (rules.power == PWR_ACTIVE && cycle < idle_from + pd_idle + 200) @(posedge vif.clk);
  entered = cycle;
  expect_true(rules.power == PWR_POWER_DOWN, $sformatf(
              "no power-down within %0d cycles of idle at PD_IDLE %0d", entered - idle_from, pd_idle
              ));
  expect_true(
      entered + 8 >= idle_from + pd_idle, $sformatf(
      "power-down %0d cycles after the channel went idle, PD_IDLE %0d", entered - idle_from, pd_idle
      ));

  // stay down with the count held at its top, then wake on a read
  repeat (500) @(posedge vif.clk);
  expect_true(rules.power == PWR_POWER_DOWN, "left power-down with no request");
  read_line(line_address(1'b1, 2, 40, 1), 3);
  wait_idle(4000, "read out of power-down");
  check_device_image();
endtask

// tCCD above tRTW and the write-to-read turnaround, and tRTP above a write's recovery, in closed
// page mode so that a WRA can follow a read of its own row
task test_timing_unusual_orders();
  longint unsigned address;
  default_settings();
  timing.wl = 2;
  timing.twtr = 2;
  timing.trtw = 4;
  timing.tccd = 10;
  timing.twr = 2;
  timing.trtp = 40;
  page_policy = PAGE_CLOSED;
  wr_high = 2;
  wr_low = 1;
  apply_reset(10);
  initialize();
  prefill_lines(line_address(1'b0, 0, 9, 0), 8);
  prefill_lines(line_address(1'b1, 3, 9, 0), 8);
  for (int i = 0; i < 600; i++) begin
    address = line_address(1'(i % 2), (i % 2) ? 3 : 0, 9, $urandom_range(0, 7));
    if ($urandom_range(0, 1)) write_line(address, i);
    else read_line(address, i);
    while (ar_queue.size() + aw_queue.size() > 6) @(posedge vif.clk);
  end
  wait_idle(40000, "mixed traffic at unusual timing orders");
  settle_writes();
  check_device_image();
endtask

// SR_REQ set while a refresh precharges, and a read close behind it
task test_sr_request_during_refresh();
  longint unsigned address;
  default_settings();
  timing.trp = 40;
  timing.trc = 70;
  apply_reset(10);
  initialize();
  address = line_address(1'b0, 6, 21, 0);
  prefill_lines(address, 4);
  for (int delay = 0; delay < 4; delay++) begin
    // an open row makes the refresh precharge first, which holds its unit busy for tRP
    read_line(address, 1);
    wait_idle(4000, "read that opens the row");
    wait_row_command(ROW_PREA, 3 * timing.trefi, "refresh precharge");
    sr_request = 1'b1;
    reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
    repeat (delay) @(posedge vif.clk);
    read_line(address + 64 * (delay % 4), 2);
    wait_idle(8000, "read against a self-refresh entry");

    sr_request = 1'b0;
    reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
    wait_power(PWR_ACTIVE, 4000, "active after SR_REQ is cleared");
  end
  check_device_image();
endtask
