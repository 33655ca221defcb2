// streams, read latency range, and power and init paths

longint unsigned write_data_slots = 0;
bit phy_watch_running = 1'b0;
longint unsigned read_issues[NUM_PC][$];
bit record_reads = 1'b0;

typedef struct {
  longint unsigned cycle;
  thb_row_cmd_e cmd;
  int pc;
} row_event_t;

row_event_t row_events[$];
bit record_rows = 1'b0;
longint unsigned rise_cycles[$];
int window_refreshes[NUM_PC];
int rise_total = 0;

// write data slots, row commands, debt rises and reads seen at the PHY
task watch_phy();
  forever begin
    @(negedge vif.clk);
    for (int pc = 0; pc < NUM_PC; pc++)
    for (int s = 0; s < NUM_SLOTS; s++)
    if (vif.phy_req.wdata[pc][s].valid === 1'b1) write_data_slots++;
    if (record_rows) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        thb_row_slot_t command;
        command = vif.phy_req.row[s];
        if (command.cmd != ROW_NOP) row_events.push_back('{cycle, command.cmd, int'(command.pc)});
      end
    end

    // a rise of PC0's debt, seen one cycle after the checker counted it
    if (rules.debt[0] + rules.refresh_commands[0] > rise_total) rise_cycles.push_back(cycle - 1);
    rise_total = rules.debt[0] + rules.refresh_commands[0];

    if (record_reads) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        thb_col_slot_t command;
        command = vif.phy_req.col[s];
        if (command.cmd inside {COL_RD, COL_RDA}) read_issues[command.pc].push_back(cycle);
      end
    end
  end
endtask

function void start_phy_watch();
  if (phy_watch_running) return;
  phy_watch_running = 1'b1;
  fork
    watch_phy();
  join_none
endfunction

// one 16-line burst at each step of a repeating pattern (1 read, 0 write), over sequential lines
task stream_pattern(longint unsigned base, longint unsigned region_lines, bit pattern[$],
                    int cycles, int warmup, output real utilization);
  longint unsigned step;
  longint unsigned start_cycle;
  longint unsigned start_slots;
  longint unsigned first_slots;
  start_phy_watch();
  step = 0;
  start_cycle = 0;
  start_slots = 0;
  first_slots = data_slots + write_data_slots;
  while (1) begin
    while (ar_queue.size() + aw_queue.size() < 4 && w_queue.size() < 6) begin
      longint unsigned address;
      address = base + LINE_BYTES * ((16 * step) % region_lines);
      if (pattern[step%pattern.size()])
        send_read(make_burst(1'b0, step % id_count, address, 15, 6, BURST_INCR));
      else send_write(make_burst(1'b1, step % id_count, address, 15, 6, BURST_INCR));
      step++;
    end
    @(posedge vif.clk);
    if (start_cycle == 0 && data_slots + write_data_slots != first_slots)
      start_cycle = cycle + warmup;
    if (start_cycle != 0 && cycle == start_cycle) begin
      start_slots = data_slots + write_data_slots;
      foreach (window_refreshes[pc]) window_refreshes[pc] = -rules.refresh_commands[pc];
    end
    if (start_cycle != 0 && cycle >= start_cycle + cycles) break;
  end
  foreach (window_refreshes[pc]) window_refreshes[pc] += rules.refresh_commands[pc];
  utilization = real'(data_slots + write_data_slots - start_slots) / real'(2 * NUM_PC * cycles);
  wait_idle(60000, "stream");
endtask

function int stream_window();
  return (4 * reference_timing().trefi + 1) / 2 + 200;
endfunction

// full-line writes of sequential lines, at the normal refresh rate
task write_stream(bit ecc, bit per_bank, string name, int warmup = 200);
  real utilization;
  bit pattern[$];
  longint unsigned base;
  default_settings();
  ecc_mode = ecc;
  model.unwritten_known = !ecc;
  refresh_per_bank = per_bank;
  apply_reset(10);
  initialize();
  base = line_address(1'b0, 0, 64, 0);
  pattern = '{1'b0};
  stream_pattern(base, 1 << 20, pattern, stream_window(), warmup, utilization);
  $display("REPORT %s: measured %0.3f%%, %0d and %0d refreshes in the window", name,
           100.0 * utilization, window_refreshes[0], window_refreshes[1]);

  // the write figure with per-bank refresh has the bar of the read streaming target
  if (per_bank) report_target(name, 100.0 * utilization, 90.0, 1'b1, "%");
  expect_true(rules.refresh_commands[0] > 0 && rules.refresh_commands[1] > 0,
              "no refresh in the run");
  if (per_bank)
    expect_true(window_refreshes[0] > 0 && window_refreshes[1] > 0, "no REFSB in the window");
  expect_true(model.writes_done > 100, $sformatf("only %0d writes completed", model.writes_done));

  // read back the first lines through the decoder, then compare the device
  send_read(make_burst(1'b0, 1, base, 63, 6, BURST_INCR));
  wait_idle(20000, "read back");
  check_device_image();
endtask

// After init the pulled-in refreshes cover 4 tREFI, so an all-bank window right after the first
// data holds no REF. The last figure starts once the debt can have reached its limit.
task test_write_streaming();
  write_stream(1'b0, 1'b1, "write_streaming_per_bank");
  write_stream(1'b0, 1'b0, "write_streaming_all_bank");
  write_stream(1'b0, 1'b0, "write_streaming_all_bank_late",
               (refresh_pull_in + refresh_postpone + 1) * timing.trefi / 2);
endtask

task test_write_streaming_ecc();
  write_stream(1'b1, 1'b1, "write_streaming_ecc_per_bank");
  write_stream(1'b1, 1'b0, "write_streaming_ecc_all_bank");
endtask

// writes at a chosen WL with refresh off, the other timings at their reference values
task write_stream_at(int wl, bit ecc, int cycles, output real utilization);
  bit pattern[$];
  longint unsigned base;
  default_settings();
  timing.wl = wl;
  refresh_enable = 1'b0;
  ecc_mode = ecc;
  model.unwritten_known = !ecc;
  apply_reset(10);
  initialize();
  base = line_address(1'b0, 0, 64, 0);
  pattern = '{1'b0};
  stream_pattern(base, 1 << 20, pattern, cycles, 1200, utilization);
  send_read(make_burst(1'b0, 1, base, 63, 6, BURST_INCR));
  wait_idle(20000, "read back");
  check_device_image();
endtask

task test_write_wl_range();
  real utilization;
  int  cycles;
  cycles = 2000;

  // A WR every cycle on each PC up to WL 12, so every wdata slot but the window's edges is used.
  // The window opens after the stream has come back to bank 0 once, because the first page miss
  // there meets a nearly empty write data buffer and leaves one gap of a few cycles.
  for (int ecc = 0; ecc < 2; ecc++) begin
    write_stream_at(12, 1'(ecc), cycles, utilization);
    $display("REPORT write_rate_wl12%s: measured %0.3f%%", ecc ? "_ecc" : "", 100.0 * utilization);
    expect_true(utilization >= real'(cycles - 2) / real'(cycles), $sformatf(
                "WL 12%s: wdata slots used %0.3f%%, a WR every cycle on each PC gives 100%%",
                ecc ? " with ECC" : "",
                100.0 * utilization
                ));
  end

  // a larger WL may be slower and stays correct
  write_stream_at(20, 1'b0, cycles, utilization);
  $display("REPORT write_rate_wl20: measured %0.3f%%", 100.0 * utilization);
endtask

// two reads to one write, each burst to its own sequential lines
task test_mixed_stream();
  real utilization;
  bit pattern[$];
  longint unsigned base;
  default_settings();
  refresh_per_bank = 1'b1;
  apply_reset(10);
  initialize();
  base = line_address(1'b0, 0, 64, 0);
  pattern = '{1'b1, 1'b1, 1'b0};
  stream_pattern(base, 1 << 20, pattern, stream_window(), 200, utilization);
  $display("REPORT mixed_stream: measured %0.3f%%, %0d and %0d refreshes in the window",
           100.0 * utilization, window_refreshes[0], window_refreshes[1]);
  expect_true(rules.refresh_commands[0] > 0 && rules.refresh_commands[1] > 0,
              "no refresh during the mixed stream");
  expect_true(model.writes_done > 50 && model.reads_done > 100, $sformatf(
              "only %0d reads and %0d writes completed", model.reads_done, model.writes_done));
  check_device_image();
endtask

// RL with tRTW kept at the reference distance from it
task set_read_latency(int rl);
  timing.rl   = rl;
  timing.trtw = rl - timing.wl + 4;
endtask

task test_read_rl_range();
  real utilization;
  bit pattern[$];
  longint unsigned base;
  longint unsigned issued[NUM_PC];
  int span;
  int window;
  int closest;
  pattern = '{1'b1};
  base = line_address(1'b0, 0, 64, 0);

  // largest RL at the full rate: the streaming target holds
  default_settings();
  refresh_per_bank = 1'b1;
  set_read_latency(57);
  apply_reset(10);
  initialize();
  prefill_lines(base, 512);
  stream_pattern(base, 512, pattern, stream_window(), 200, utilization);
  report_target("streaming_rl57", 100.0 * utilization, 90.0, 1'b1, "%");
  expect_true(window_refreshes[0] > 0 && window_refreshes[1] > 0,
              "RL 57: no refresh in the streaming window");

  // largest RL of the register: at most 32 reads in any floor((RL + 3) / 2) + 2 cycles
  default_settings();
  refresh_enable = 1'b0;
  set_read_latency(255);
  apply_reset(10);
  initialize();
  prefill_lines(base, 512);
  span   = (timing.rl + 3) / 2 + 2;
  window = 12 * span;
  foreach (read_issues[pc]) read_issues[pc].delete();
  record_reads = 1'b1;
  stream_pattern(base, 512, pattern, window, 2 * span, utilization);
  record_reads = 1'b0;
  for (int pc = 0; pc < NUM_PC; pc++) begin
    closest = span * 4;
    for (int i = 0; i + 32 < read_issues[pc].size(); i++) begin
      int distance;
      distance = int'(read_issues[pc][i+32] - read_issues[pc][i]);
      if (distance < closest) closest = distance;
    end
    issued[pc] = read_issues[pc].size();
    expect_true(issued[pc] > 64, $sformatf("RL 255: only %0d reads on PC%0d", issued[pc], pc));
    expect_true(
        closest >= span, $sformatf(
        "RL 255: PC%0d issued 33 reads in %0d cycles, at most 32 in %0d allowed", pc, closest, span
        ));
    $display("REPORT read_rate_rl255_pc%0d: %0d reads, 33 in no fewer than %0d cycles (limit %0d)",
             pc, issued[pc], closest, span);
  end
  $display("REPORT streaming_rl255: measured %0.3f%%, tag limit %0.3f%%", 100.0 * utilization,
           100.0 * 32.0 / real'(span));

  // the tags are the only limit, so the rate reaches it within one batch of the window
  expect_true(utilization >= (32.0 / real'(span)) * real'(window - span) / real'(window), $sformatf(
              "RL 255: data utilization %0.3f%% below the tag limit %0.3f%%",
              100.0 * utilization,
              100.0 * 32.0 / real'(span)
              ));
endtask

// cycles until the next debt rise of a PC, as the checker counts it
function int cycles_to_rise(int pc);
  return int'((rules.interval_slots(temp_level) - rules.interval_count[pc] + 1) / 2);
endfunction

function int interval_cycles();
  return int'((rules.interval_slots(temp_level) + 1) / 2);
endfunction

// wait so that a request sent now reaches its handshake about offset cycles after a debt rise
task wait_phase(int pc, int offset, int lead);
  int delay;
  delay = cycles_to_rise(pc) + offset - lead;
  while (delay < 4) delay += interval_cycles();
  repeat (delay) @(posedge vif.clk);
endtask

task lone_read_latency(longint unsigned address, int budget, string what, output int latency);
  tb_location_t location;
  longint unsigned accepted;
  int waited;
  location = decode_line(address >> LINE_OFFSET_WIDTH);
  expect_true(!rules.open[location.pc][location.bank], $sformatf(
              "%s: bank %0d of PC%0d is open before the read", what, location.bank, location.pc));
  accepted = ar_count;
  read_line(address, 6);
  while (ar_count == accepted) @(posedge vif.clk);
  waited = 0;
  while (vif.r_valid !== 1'b1 && waited < 4000) begin
    @(posedge vif.clk);
    waited++;
  end
  latency = int'(cycle - last_ar_cycle);
  $display("%s: AR handshake in cycle %0d, first RVALID %0d cycles later, budget %0d", what,
           last_ar_cycle, latency, budget);
  expect_true(
      vif.r_valid === 1'b1 && latency <= budget, $sformatf(
      "%s: first RVALID %0d cycles after the AR handshake, budget %0d", what, latency, budget));
  wait_idle(4000, what);
endtask

int worst_debt[NUM_PC];

task track_debt(ref bit running);
  while (running) begin
    @(posedge vif.clk);
    for (int pc = 0; pc < NUM_PC; pc++)
    if (rules.debt[pc] > worst_debt[pc]) worst_debt[pc] = rules.debt[pc];
  end
endtask

// lone requests to closed banks at a sweep of phases around the pull-in after each debt rise,
// where the bounds need the debt of the request's PC at or below zero
task lone_requests_around_refresh(bit per_bank, bit ecc);
  int offsets[$];
  int refresh_time;
  int write_budget;
  int read_budget;
  int quiet_budget;
  int delayed;
  string mode;
  longint unsigned write_addresses[$];
  longint unsigned read_addresses[$];
  default_settings();
  refresh_per_bank = per_bank;
  page_policy = PAGE_CLOSED;
  ecc_mode = ecc;
  model.unwritten_known = !ecc;
  apply_reset(10);
  initialize();
  refresh_time = per_bank ? timing.trfcsb : timing.trfc;
  if (ecc) write_budget = (refresh_time + timing.rl + timing.trcd + 1) / 2 + 20;
  else write_budget = (refresh_time + timing.trcd + 1) / 2 + 12;
  read_budget = (refresh_time + timing.rl + timing.trcd + 1) / 2 + 10;
  quiet_budget = (timing.rl + timing.trcd + 1) / 2 + 10;
  delayed = 0;
  mode = {per_bank ? "per-bank" : "all-bank", ecc ? ", ECC" : ""};
  if (per_bank) offsets = '{-4, -1, 0, 1, 2, 3, 5, 12, 30, 60};
  else offsets = '{-4, -1, 0, 1, 2, 3, 5, 12, 60, 140};
  for (int k = 0; k < offsets.size(); k++) begin
    write_addresses.push_back(line_address(1'(k % 2), k % num_banks, 501, k % 16));
    read_addresses.push_back(line_address(1'(k % 2), (k + 1) % num_banks, 502, k % 16));
    if (ecc) begin
      write_line(write_addresses[k], 1);
      write_line(read_addresses[k], 2);
    end
  end
  if (ecc && per_bank) begin
    for (int bank = 0; bank < num_banks; bank++) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        write_line(line_address(1'(pc), bank, 503, 3), 3);
        write_line(line_address(1'(pc), bank, 504, 3), 4);
      end
    end
  end
  if (ecc) begin
    wait_idle(20000, "prefill");
    settle_writes();
  end

  foreach (offsets[k]) begin
    bit running;
    int pc;
    int latency;
    longint unsigned write_address;
    longint unsigned read_address;
    pc = k % 2;
    write_address = write_addresses[k];
    read_address = read_addresses[k];
    worst_debt = '{default: -100};
    running = 1'b1;
    fork
      track_debt(running);
      begin
        wait_phase(pc, offsets[k], 2);
        if (ecc)
          lone_write_latency(make_burst(1'b1, 3, write_address + 5, 0, 2, BURST_INCR), write_budget,
                             1'b1, $sformatf("partial ECC write (%s), offset %0d", mode, offsets[k]
                             ));
        else
          lone_write_latency(make_burst(1'b1, 1, write_address, 0, 6, BURST_INCR), write_budget,
                             1'b0, $sformatf("full-line write (%s), offset %0d", mode, offsets[k]));
        wait_phase(pc, offsets[k], 2);
        lone_read_latency(read_address, read_budget, $sformatf(
                          "lone read (%s), offset %0d", mode, offsets[k]), latency);
        if (latency > quiet_budget) delayed++;
        running = 1'b0;
      end
    join
    expect_true(worst_debt[pc] <= 0, $sformatf(
                "%s, offset %0d: debt of PC%0d reached %0d, outside the bound's condition",
                mode,
                offsets[k],
                pc,
                worst_debt[pc]
                ));
  end

  // a REFSB holds only its bank, so also aim at the bank of a pull-in just seen on the bus
  if (per_bank) begin
    foreach (offsets[k]) begin
      int pc;
      int bank;
      int latency;
      if (offsets[k] < 0) continue;
      pc = k % 2;
      wait_refresh_bank(pc, bank);
      repeat (offsets[k]) @(posedge vif.clk);
      expect_true(rules.debt[pc] <= 0, $sformatf(
                  "%s, REFSB + %0d: debt of PC%0d is %0d", mode, offsets[k], pc, rules.debt[pc]));
      if (ecc)
        lone_write_latency(make_burst(
                           1'b1, 3, line_address(1'(pc), bank, 503, 3) + 9, 0, 2, BURST_INCR),
                           write_budget, 1'b1, $sformatf(
                           "partial ECC write to bank %0d, REFSB + %0d", bank, offsets[k]));
      else
        lone_write_latency(make_burst(1'b1, 1, line_address(1'(pc), bank, 503, 3), 0, 6, BURST_INCR
                           ), write_budget, 1'b0, $sformatf(
                           "full-line write to bank %0d, REFSB + %0d", bank, offsets[k]));
      wait_refresh_bank(pc, bank);
      repeat (offsets[k]) @(posedge vif.clk);
      lone_read_latency(line_address(1'(pc), bank, 504, 3), read_budget, $sformatf(
                        "lone read to bank %0d, REFSB + %0d", bank, offsets[k]), latency);
      if (latency > quiet_budget) delayed++;
    end
  end

  // the sweep must have met a refresh at least once
  $display("%s: %0d lone reads delayed by refresh", mode, delayed);
  expect_true(delayed > 0, $sformatf("%s: no lone read met a refresh", mode));
  check_device_image();
endtask

// wait for the next REFSB of a PC and give its bank
task wait_refresh_bank(int pc, output int bank);
  int waited;
  bank   = -1;
  waited = 0;
  while (bank < 0 && waited < 4000) begin
    @(negedge vif.clk);
    waited++;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      thb_row_slot_t command;
      command = vif.phy_req.row[s];
      if (command.cmd == ROW_REFSB && int'(command.pc) == pc) bank = int'(command.bank);
    end
  end
  expect_true(bank >= 0, $sformatf("no REFSB on PC%0d within %0d cycles", pc, waited));
  if (bank < 0) bank = 0;
endtask

// first row command of a kind carried in a cycle at or after from, or -1
function longint first_row_event(thb_row_cmd_e kind, longint from, int pc = -1);
  foreach (row_events[i]) begin
    if (row_events[i].cmd == kind && longint'(row_events[i].cycle) >= from &&
        (pc < 0 || row_events[i].pc == pc))
      return longint'(row_events[i].cycle);
  end
  return -1;
endfunction

// a lone line request sent now, with its handshake and entry cycles
task lone_request(bit is_write, longint unsigned address, output longint handshake,
                  output longint arrival);
  if (is_write) begin
    write_line(address, 7);
    while (w_queue.size() != 0) @(negedge vif.clk);
    handshake = longint'(cycle) - 1;
    arrival   = handshake + 1;
  end else begin
    longint unsigned accepted;
    accepted = ar_count;
    read_line(address, 8);
    while (ar_count == accepted) @(negedge vif.clk);
    handshake = longint'(last_ar_cycle);
    arrival   = handshake + 2;
  end
endtask

// wait until the request has completed and, for a write, its WR has gone out
task complete_request(bit is_write, longint unsigned writes_before, string what);
  int waited;
  wait_idle(6000, what);
  waited = 0;
  while (is_write && rules.write_commands == writes_before && waited < 6000) begin
    @(posedge vif.clk);
    waited++;
  end
  expect_true(!is_write || rules.write_commands > writes_before, {what, ": no WR reached the PHY"});
endtask

// a read of one line that completes on an active channel, giving the cycle it completed in
task wake_read(longint unsigned address, output longint done);
  read_line(address, 9);
  wait_idle(6000, "wake-up read");
  done = longint'(cycle);
endtask

// requests placed around the power-down entry, and debt rises placed around it
task test_power_down_abort();
  longint done;
  longint entry;
  longint pde;
  longint pdx;
  longint handshake;
  longint arrival;
  longint rise;
  int delay;
  int offsets[$];
  int withdrawn;
  int exited;
  int in_rise_cycle;
  int idle_start;
  int interval;
  int wake_cycles;
  longint woke;
  longint unsigned wake;
  bit [31:0] status;

  // requests against a pending PDE, refresh off so that only the request decides
  default_settings();
  refresh_enable = 1'b0;
  pd_enable = 1'b1;
  pd_idle = 32;
  apply_reset(10);
  initialize();
  start_phy_watch();
  row_events.delete();
  record_rows = 1'b1;
  wake = line_address(1'b0, 1, 40, 0);
  wake_read(wake, done);
  wait_power(PWR_POWER_DOWN, 4000, "power-down entry");
  pde   = first_row_event(ROW_PDE, done);
  delay = int'(pde - done);
  $display("power-down: PDE %0d cycles after the last read completed", delay);
  offsets = '{-6, -4, -3, -2, -1, 0, 1, 2, 3, 4, 6};
  withdrawn = 0;
  exited = 0;
  foreach (offsets[k]) begin
    bit is_write;
    longint unsigned writes_before;
    string what;
    is_write = (k % 2 == 1);
    what = $sformatf("%s at PDE %0d", is_write ? "write" : "read", offsets[k]);
    wait_power(PWR_POWER_DOWN, 4000, "power-down entry");
    wake_read(wake, done);
    repeat (delay + offsets[k] - 2) @(posedge vif.clk);
    writes_before = rules.write_commands;
    lone_request(is_write, line_address(1'(k % 2), 2 + k % 8, 60 + k, k % 16), handshake, arrival);
    complete_request(is_write, writes_before, what);
    expect_true(rules.power == PWR_ACTIVE, {what, ": completed in power-down"});

    // a PDE carried after the arrival was not withdrawn
    pde = first_row_event(ROW_PDE, done);
    if (pde >= 0 && pde <= longint'(cycle)) begin
      expect_true(pde <= arrival, $sformatf(
                  "%s: PDE carried in cycle %0d, after the arrival in cycle %0d", what, pde, arrival
                  ));
      pdx = first_row_event(ROW_PDX, pde);
      expect_true(pdx > pde, {what, ": no PDX after the PDE"});
      exited++;
    end else withdrawn++;
    $display("%s: handshake %0d cycles after the last read, arrival %0d, PDE %s", what,
             handshake - done, arrival - done, (pde >= 0 && pde <= longint'(cycle)) ? $sformatf
             ("in cycle %0d", pde - done) : "withdrawn");
  end
  expect_true(withdrawn > 0 && exited > 0, $sformatf(
              "sweep missed the PDE: %0d requests before it, %0d after it", withdrawn, exited));
  wait_power(PWR_POWER_DOWN, 4000, "power-down after the sweep");
  repeat (2) @(posedge vif.clk);
  reg_read(REG_STATUS, status);
  expect_true(status[5:4] == 2'd1, $sformatf("STATUS.POWER %0d in power-down", status[5:4]));

  // PD_IDLE places a pending PDE at chosen distances from the cycle in which a pseudo-channel
  // wakes, tCKE + tXP + 8 slots ahead of a debt rise
  default_settings();
  pd_enable = 1'b1;
  pd_idle = 64;
  refresh_pull_in = 0;
  apply_reset(10);
  initialize();
  row_events.delete();
  rise_cycles.delete();
  interval = interval_cycles();
  wake_cycles = (timing.tcke + timing.txp + 8) / 2;
  while (rise_cycles.size() == 0) @(posedge vif.clk);
  rise  = longint'(rise_cycles[$]);
  delay = 0;
  while (first_row_event(
      ROW_PDE, rise
  ) < 0 && delay < 4000) begin
    @(posedge vif.clk);
    delay++;
  end
  pde = first_row_event(ROW_PDE, rise);
  expect_true(pde >= 0, "no PDE after the first debt rise");
  idle_start = int'(pde - rise) - pd_idle;
  $display("power-down: PDE %0d cycles after a debt rise with PD_IDLE %0d", pde - rise, pd_idle);
  offsets = '{-6, -3, -2, -1, 0, 1, 2, 3, 6};
  withdrawn = 0;
  exited = 0;
  in_rise_cycle = 0;
  foreach (offsets[k]) begin
    int count;
    string what;
    what  = $sformatf("wake at PDE %0d", -offsets[k]);
    count = rise_cycles.size();
    while (rise_cycles.size() == count) @(posedge vif.clk);
    rise = longint'(rise_cycles[$]);
    reg_write(REG_PD_IDLE, 32'(interval + offsets[k] - idle_start - wake_cycles));
    while (rise_cycles.size() == count + 1) @(posedge vif.clk);
    rise = longint'(rise_cycles[$]);
    woke = rise - wake_cycles;
    repeat (40) @(posedge vif.clk);

    // PDE before the wake, in its cycle (two cycles either way for the checker's phase and the
    // rounding of L / 2) or never, and the PDX early enough that tXP has passed at the rise
    pde = first_row_event(ROW_PDE, woke - 30);
    if (pde >= 0 && pde < woke + 30) begin
      expect_true(pde <= woke + 2, $sformatf(
                  "%s: PDE carried %0d cycles after PC0 woke", what, pde - woke));
      pdx = first_row_event(ROW_PDX, pde);
      expect_true(pdx >= 0 && pdx <= (pde > woke ? pde : woke) + (timing.tcke + 1) / 2 + 3,
                  $sformatf("%s: PDE in cycle %0d, woke in %0d, PDX in %0d", what, pde, woke, pdx));
      expect_true(pdx >= 0 && 2 * pdx + timing.txp <= 2 * rise + 2, $sformatf(
                  "%s: PDX in cycle %0d, tXP not passed at the rise in %0d", what, pdx, rise));
      if (pde >= woke - 2) in_rise_cycle++;
      else exited++;
    end else withdrawn++;
    expect_true(first_row_event(ROW_REF, rise, 0) >= 0 && first_row_event(ROW_REF, rise, 1) >= 0, {
                what, ": no refresh after the rise"});
    $display("%s: PDE %s", what, (pde >= 0 && pde < woke + 30) ? $sformatf
             ("%0d cycles from the wake", pde - woke) : "withdrawn");
  end
  expect_true(withdrawn > 0 && exited > 0, $sformatf(
              "sweep missed the rise: %0d PDEs before it, %0d withdrawn", exited, withdrawn));
  $display("wakes: %0d PDEs before, %0d in the wake cycle, %0d withdrawn", exited, in_rise_cycle,
           withdrawn);
  record_rows = 1'b0;
  read_line(wake, 1);
  wait_idle(4000, "read after the sweep");
endtask

// requests placed around the self-refresh entry, and urgent refreshes placed in its close
task test_self_refresh_abort();
  longint done;
  longint sre;
  longint srx;
  longint prea;
  longint handshake;
  longint arrival;
  longint rise;
  longint write_start;
  int delay;
  int close_delay;
  int offsets[$];
  int withdrawn;
  int exited;
  int in_close;
  int urgency_limit;
  int sre_wait;
  int in_wait;
  longint unsigned wake;
  bit [31:0] status;

  // requests against a pending entry, refresh off so that only the request decides
  default_settings();
  refresh_enable = 1'b0;
  sr_enable = 1'b1;
  sr_idle = 40;
  apply_reset(10);
  initialize();
  start_phy_watch();
  row_events.delete();
  record_rows = 1'b1;
  wake = line_address(1'b1, 3, 41, 0);
  wake_read(wake, done);
  wait_power(PWR_SELF_REF, 4000, "self-refresh entry");
  sre   = first_row_event(ROW_SRE, done);
  delay = int'(sre - done);
  prea  = first_row_event(ROW_PREA, done);
  $display("self-refresh: PREA %0d and SRE %0d cycles after the last read completed", prea - done,
           delay);
  offsets = '{-12, -9, -7, -5, -4, -3, -2, -1, 0, 1, 2, 4};
  withdrawn = 0;
  exited = 0;
  foreach (offsets[k]) begin
    bit is_write;
    longint unsigned writes_before;
    string what;
    is_write = (k % 2 == 1);
    what = $sformatf("%s at SRE %0d", is_write ? "write" : "read", offsets[k]);
    wait_power(PWR_SELF_REF, 4000, "self-refresh entry");
    wake_read(wake, done);
    repeat (delay + offsets[k] - 2) @(posedge vif.clk);
    writes_before = rules.write_commands;
    lone_request(is_write, line_address(1'(k % 2), 4 + k % 8, 70 + k, k % 16), handshake, arrival);
    complete_request(is_write, writes_before, what);
    expect_true(rules.power == PWR_ACTIVE, {what, ": completed in self-refresh"});

    // an SRE carried before the request completed must have been left again
    sre = first_row_event(ROW_SRE, done);
    if (sre >= 0 && sre <= longint'(cycle)) begin
      srx = first_row_event(ROW_SRX, sre);
      expect_true(srx > sre, {what, ": no SRX after the SRE"});
      exited++;
    end else withdrawn++;
    $display("%s: handshake %0d cycles after the last read, arrival %0d, SRE %s", what,
             handshake - done, arrival - done, (sre >= 0 && sre <= longint'(cycle)) ? $sformatf
             ("in cycle %0d", sre - done) : "withdrawn");
  end
  expect_true(withdrawn > 0 && exited > 0, $sformatf(
              "sweep missed the SRE: %0d requests before it, %0d after it", withdrawn, exited));

  // urgent refreshes in the close: every positive debt is urgent, and the counters restart once
  // tXS has passed after the SRX
  default_settings();
  refresh_postpone = 1;
  refresh_pull_in  = 0;
  apply_reset(10);
  initialize();
  row_events.delete();
  urgency_limit = refresh_close_bound(1'b0);
  sre_wait = int'(rules.sre_wait_slots());
  in_wait = 0;
  sr_request = 1'b1;
  reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
  wait_power(PWR_SELF_REF, 4000, "self-refresh entry");
  offsets = '{-400, -10, -8, -6, -5, -4, -3, -2, -1, 0, 1, 2, 4};
  close_delay = 0;
  in_close = 0;
  foreach (offsets[k]) begin
    string  what;
    longint refresh[NUM_PC];
    what = $sformatf("close %0d cycles from the rise", offsets[k]);

    // leave self-refresh and open a bank in each PC
    sr_request = 1'b0;
    reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
    wait_power(PWR_ACTIVE, 4000, "self-refresh exit");
    repeat (timing.txs / 2 + 4) @(posedge vif.clk);
    for (int i = 0; i < 4; i++) read_line(line_address(1'(i % 2), 6 + i, 80 + k, i), 2);
    wait_idle(4000, "reads that open banks");
    rise = longint'(cycle) + cycles_to_rise(0);

    // the first entry has no rise near it and measures the delay to its PREA
    sr_request = 1'b1;
    if (k > 0) begin
      delay = int'(rise - longint'(cycle)) + offsets[k] - close_delay;
      expect_true(delay > 0, {what, ": phase already passed"});
      repeat (delay) @(posedge vif.clk);
    end
    write_start = longint'(cycle);
    reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
    wait_power(PWR_SELF_REF, 4000, {what, ": self-refresh entry"});
    repeat (4) @(posedge vif.clk);
    prea = first_row_event(ROW_PREA, write_start);
    sre  = first_row_event(ROW_SRE, write_start);
    if (k == 0) begin
      close_delay = int'(prea - write_start);
      $display("self-refresh: PREA %0d cycles after the SR_REQ write began", close_delay);
      continue;
    end
    reg_read(REG_STATUS, status);
    expect_true(status[5:4] == 2'd2, $sformatf("%s: STATUS.POWER %0d after SRE", what, status[5:4]
                ));

    // the counters are held from the SRE, so a rise after it is not seen
    if (sre <= rise + 1) begin
      $display("%s: PREA %0d, SRE %0d cycles from the rise", what, prea - rise, sre - rise);
      continue;
    end

    // A rise before the entry found neither debt positive is refreshed within U and before the
    // SRE. A rise in the SRE's wait leaves the SRE standing, at most max(E - 1, 4) slots later.
    for (int pc = 0; pc < NUM_PC; pc++) begin
      refresh[pc] = first_row_event(ROW_REF, rise - 2, pc);
      if (refresh[pc] >= 0 && refresh[pc] < sre) begin
        expect_true(2 * (refresh[pc] - rise) + 1 <= urgency_limit + 2, $sformatf(
                    "%s: REF of PC%0d %0d slots after the rise, U is %0d",
                    what,
                    pc,
                    2 * (refresh[pc] - rise) + 1,
                    urgency_limit
                    ));
      end else begin
        expect_true(2 * (sre - rise) <= sre_wait + 2, $sformatf(
                    "%s: no REF of PC%0d before the SRE %0d slots after the rise, wait at most %0d",
                    what,
                    pc,
                    2 * (sre - rise),
                    sre_wait
                    ));
        if (pc == 0) in_wait++;
      end
    end
    if (prea >= 0 && prea < rise && sre > rise) in_close++;
    $display("%s: PREA %0d, REF %s and %s, SRE %0d cycles from the rise", what, prea - rise,
             refresh[0] < 0 ? "none" : $sformatf("%0d", refresh[0] - rise),
             refresh[1] < 0 ? "none" : $sformatf("%0d", refresh[1] - rise), sre - rise);
  end
  expect_true(in_close > 0, "no rise fell between the PREA and the SRE of an entry");
  $display("urgent refresh in the close: %0d of %0d entries, rise in the SRE's wait: %0d",
           in_close, offsets.size() - 1, in_wait);
  sr_request = 1'b0;
  reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
  wait_power(PWR_ACTIVE, 4000, "self-refresh exit");
  record_rows = 1'b0;
  read_line(wake, 1);
  wait_idle(4000, "read after the sweep");
endtask

// CATTRIP at one step of the init sequence: the sequence stops there and INIT_DONE stays 0
task cattrip_in_init(int step, string what);
  bit [31:0] status;
  longint unsigned commands;
  longint unsigned columns;
  longint cattrip_cycle;
  bit reset_level;
  bit cke_level;
  int waited;
  default_settings();
  mr_enable = 16'hFFFF;
  reset_hold_cycles = (step == 0) ? 300 : 16;
  power_up_cycles = (step == 2) ? 300 : 8;
  phy_ready_level = (step != 1);
  apply_reset(10);
  program_registers();
  reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
  reg_write(REG_CTRL, ctrl_value(1'b1, 1'b1));
  rules.init_start = longint'(cycle) + 1;

  // reach the step
  case (step)
    0: repeat (100) @(posedge vif.clk);
    1, 2: begin
      waited = 0;
      while (vif.phy_req.dram_rst_n !== 1'b1 && waited < 2000) begin
        @(posedge vif.clk);
        waited++;
      end
      repeat (100) @(posedge vif.clk);
    end
    default: begin
      waited = 0;
      while (rules.last_mr_index < 2 && waited < 4000) begin
        @(posedge vif.clk);
        waited++;
      end
    end
  endcase
  expect_true(!rules.init_complete, {what, ": init completed before CATTRIP"});
  cattrip_level = 1'b1;
  while (cattrip_first_cycle < 0) @(posedge vif.clk);
  cattrip_cycle = cattrip_first_cycle;

  // commands already chosen may still reach the PHY in the next cycle
  @(negedge vif.clk);
  while (longint'(cycle) < cattrip_cycle + 2) @(negedge vif.clk);
  commands = rules.commands_seen;
  columns = rules.col_commands;
  reset_level = vif.phy_req.dram_rst_n;
  cke_level = vif.phy_req.cke;
  if (step == 1) phy_ready_level = 1'b1;

  // nothing moves from here on, and requests are refused
  for (int i = 0; i < 4; i++) begin
    write_line(line_address(1'(i % 2), i, 9, i), 1);
    read_line(line_address(1'(i % 2), i, 9, i), 2);
  end
  waited = 0;
  while (waited < 800) begin
    @(negedge vif.clk);
    waited++;
    if (vif.phy_req.dram_rst_n !== reset_level || vif.phy_req.cke !== cke_level) break;
  end
  expect_true(waited == 800, $sformatf(
              "%s: dram_rst_n %0d and cke %0d after CATTRIP, now %0d and %0d",
              what,
              reset_level,
              cke_level,
              vif.phy_req.dram_rst_n,
              vif.phy_req.cke
              ));
  wait_idle(4000, {what, ": requests after CATTRIP"});
  expect_true(rules.commands_seen == commands, $sformatf(
              "%s: %0d commands from cycle %0d, two cycles after CATTRIP rose",
              what,
              rules.commands_seen - commands,
              cattrip_cycle + 2
              ));
  expect_true(rules.col_commands == columns, {what, ": column command after CATTRIP"});
  reg_read(REG_STATUS, status);
  expect_true(!status[STATUS_INIT_DONE] && status[STATUS_SHUTDOWN], $sformatf(
              "%s: STATUS %h, expected SHUTDOWN without INIT_DONE", what, status));
  reg_read(REG_INT_STATUS, status);
  expect_true(status[IRQ_CATTRIP] && !status[IRQ_INIT_DONE], $sformatf(
              "%s: INT_STATUS %h, expected CATTRIP without INIT_DONE", what, status));
  $display("%s: dram_rst_n %0d, cke %0d, %0d commands before CATTRIP, STATUS %h", what,
           reset_level, cke_level, commands, status);
endtask

task test_cattrip_in_init();
  cattrip_in_init(0, "CATTRIP in the device reset");
  cattrip_in_init(1, "CATTRIP before phy_ready");
  cattrip_in_init(2, "CATTRIP in the power-up wait");
  cattrip_in_init(3, "CATTRIP between MRS commands");
endtask
