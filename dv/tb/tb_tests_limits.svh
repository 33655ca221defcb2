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

// tRAS and tRC lowered while the waits of an open row still run, by the procedure for a locked
// register, so that each counter holds a wait above the new option's end
task test_timing_lowered_in_wait();
  localparam int OldTras = 200;
  localparam int OldTrc = 250;
  longint unsigned address;
  longint unsigned other;
  longint read_cycle;
  longint changed_cycle;
  default_settings();
  refresh_enable = 1'b0;
  timing.tras = OldTras;
  timing.trc = OldTrc;
  timing.trfc = 40;
  apply_reset(10);
  initialize();
  address = line_address(1'b0, 3, 50, 0);
  other   = line_address(1'b0, 3, 51, 0);
  prefill_lines(address, 2);
  prefill_lines(other, 2);
  repeat (2 * OldTrc) @(posedge vif.clk);

  // open a row, then lower both waits with no request outstanding
  read_cycle = longint'(cycle);
  read_line(address, 1);
  wait_idle(4000, "read that opens the row");
  reg_write(REG_CTRL, ctrl_value(1'b0, 1'b0));
  repeat ((timing.trfc + 1) / 2) @(posedge vif.clk);
  timing.tras = 28;
  timing.trc  = 40;
  reg_write(REG_TIM1, {8'(timing.tfaw), 8'(timing.trrd), 8'(timing.trc), 8'(timing.tras)});
  changed_cycle = longint'(cycle);
  reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
  $display("TIM1 lowered %0d cycles after the read's AR", changed_cycle - read_cycle);

  // the old tRAS, counted from the read's AR, must still run past the new tRC by a margin
  expect_true(2 * (changed_cycle - read_cycle) + 4 < OldTras - timing.trc, $sformatf(
              "TIM1 written %0d cycles after the read, too late to lower a running wait",
              changed_cycle - read_cycle
              ));

  // a row miss on the bank, then traffic at the new timings
  read_line(other, 2);
  wait_idle(4000, "row miss after the change");
  for (int i = 0; i < 40; i++) begin
    if (i % 3 == 0) write_line((i % 2) ? other + 64 : address + 64, i);
    else read_line((i % 2) ? other : address, i);
    while (ar_queue.size() + aw_queue.size() > 4) @(posedge vif.clk);
  end
  wait_idle(20000, "row misses at the new timings");
  settle_writes();
  check_device_image();
endtask

// CATTRIP in the cycles around the first init PREA: at most the command already chosen reaches
// the PHY, none follows and INIT_DONE stays 0
task test_cattrip_at_init_prea();
  bit [31:0] status;
  longint unsigned commands;
  int waited;
  for (int offset = 0; offset < 4; offset++) begin
    default_settings();
    mr_enable  = 16'hFFFF;
    timing.txp = 6;
    apply_reset(10);
    program_registers();
    reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
    reg_write(REG_CTRL, ctrl_value(1'b1, 1'b1));
    rules.init_start = longint'(cycle) + 1;

    // the first PREA is offered (tXP + 1) / 2 cycles after CKE rises
    waited = 0;
    while (vif.phy_req.cke !== 1'b1 && waited < 4000) begin
      @(posedge vif.clk);
      waited++;
    end
    expect_true(waited < 4000, "CKE did not rise in init");
    repeat ((timing.txp + 1) / 2 + offset - 3) @(posedge vif.clk);
    cattrip_level = 1'b1;
    while (cattrip_first_cycle < 0) @(posedge vif.clk);

    @(negedge vif.clk);
    while (longint'(cycle) < cattrip_first_cycle + 2) @(negedge vif.clk);
    commands = rules.commands_seen;
    repeat (400) @(negedge vif.clk);
    expect_true(rules.commands_seen == commands, $sformatf(
                "offset %0d: %0d commands from two cycles after CATTRIP rose",
                offset,
                rules.commands_seen - commands
                ));
    expect_true(!rules.init_complete, $sformatf("offset %0d: init completed after CATTRIP", offset
                ));
    reg_read(REG_STATUS, status);
    expect_true(!status[STATUS_INIT_DONE] && status[STATUS_SHUTDOWN], $sformatf(
                "offset %0d: STATUS %h, expected SHUTDOWN without INIT_DONE", offset, status));
    $display("CATTRIP at offset %0d from the first PREA offer: %0d commands, cycle %0d", offset,
             commands, cattrip_first_cycle);
  end
endtask
