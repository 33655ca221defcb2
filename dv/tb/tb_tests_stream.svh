// streams, read latency range, and power and init paths

longint unsigned write_slots = 0;
bit write_slot_monitor = 1'b0;
longint unsigned read_issues[NUM_PC][$];
bit record_reads = 1'b0;

// write data slots and read commands seen at the PHY
task watch_phy();
  forever begin
    @(negedge vif.clk);
    for (int pc = 0; pc < NUM_PC; pc++)
    for (int s = 0; s < NUM_SLOTS; s++) if (vif.phy_req.wdata[pc][s].valid === 1'b1) write_slots++;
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
  if (write_slot_monitor) return;
  write_slot_monitor = 1'b1;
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
  first_slots = data_slots + write_slots;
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
    if (start_cycle == 0 && data_slots + write_slots != first_slots) start_cycle = cycle + warmup;
    if (start_cycle != 0 && cycle == start_cycle) start_slots = data_slots + write_slots;
    if (start_cycle != 0 && cycle >= start_cycle + cycles) break;
  end
  utilization = real'(data_slots + write_slots - start_slots) / real'(2 * NUM_PC * cycles);
  wait_idle(60000, "stream");
endtask

function int stream_window();
  return (4 * reference_timing().trefi + 1) / 2 + 200;
endfunction

// full-line writes of sequential lines, per-bank refresh at the normal rate
task write_stream(bit ecc, string name);
  real utilization;
  bit pattern[$];
  longint unsigned base;
  default_settings();
  ecc_mode = ecc;
  model.unwritten_known = !ecc;
  refresh_per_bank = 1'b1;
  apply_reset(10);
  initialize();
  base = line_address(1'b0, 0, 64, 0);
  pattern = '{1'b0};
  stream_pattern(base, 1 << 20, pattern, stream_window(), 200, utilization);
  $display("REPORT %s: measured %0.3f%%", name, 100.0 * utilization);
  expect_true(rules.refresh_commands[0] > 0 && rules.refresh_commands[1] > 0,
              "no refresh during the write stream");
  expect_true(model.writes_done > 100, $sformatf("only %0d writes completed", model.writes_done));

  // read back the first lines through the decoder, then compare the device
  send_read(make_burst(1'b0, 1, base, 63, 6, BURST_INCR));
  wait_idle(20000, "read back");
  check_device_image();
endtask

task test_write_streaming();
  write_stream(1'b0, "write_streaming");
endtask

task test_write_streaming_ecc();
  write_stream(1'b1, "write_streaming_ecc");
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
  $display("REPORT mixed_stream: measured %0.3f%%", 100.0 * utilization);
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

  // largest RL of the register: at most 32 reads in any floor((RL + 3) / 2) + 2 cycles
  default_settings();
  refresh_enable = 1'b0;
  set_read_latency(255);
  apply_reset(10);
  initialize();
  prefill_lines(base, 512);
  span = (timing.rl + 3) / 2 + 2;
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
    expect_true(closest >= span, $sformatf(
                "RL 255: PC%0d issued 33 reads in %0d cycles, at most 32 in %0d allowed",
                pc, closest, span));
    $display("REPORT read_rate_rl255_pc%0d: %0d reads, 33 reads span at least %0d cycles (limit %0d)",
             pc, issued[pc], closest, span);
  end
  $display("REPORT streaming_rl255: measured %0.3f%%, tag limit %0.3f%%", 100.0 * utilization,
           100.0 * 32.0 / real'(span));

  // the tags are the only limit, so the rate reaches it within one batch of the window
  expect_true(utilization >= (32.0 / real'(span)) * real'(window - span) / real'(window), $sformatf(
              "RL 255: data utilization %0.3f%% below the tag limit %0.3f%%",
              100.0 * utilization, 100.0 * 32.0 / real'(span)));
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
  expect_true(vif.r_valid === 1'b1 && latency <= budget, $sformatf(
              "%s: first RVALID %0d cycles after the AR handshake, budget %0d", what, latency, budget
              ));
  wait_idle(4000, what);
endtask

int worst_debt[NUM_PC];

task track_debt(ref bit running);
  while (running) begin
    @(posedge vif.clk);
    for (int pc = 0; pc < NUM_PC; pc++) if (rules.debt[pc] > worst_debt[pc]) worst_debt[pc] = rules.debt[pc];
  end
endtask

// lone requests to closed banks, placed at a sweep of phases around the pull-in that follows
// each debt rise; the bounds hold while the debt of the request's PC stays at or below zero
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
                             1'b1, $sformatf("partial ECC write (%s), offset %0d", mode, offsets[k]));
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
                "%s, offset %0d: debt of PC%0d reached %0d, outside the bound's condition", mode,
                offsets[k], pc, worst_debt[pc]));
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
        lone_write_latency(make_burst(1'b1, 3, line_address(1'(pc), bank, 503, 3) + 9, 0, 2,
                                      BURST_INCR), write_budget, 1'b1, $sformatf(
                           "partial ECC write to bank %0d, REFSB + %0d", bank, offsets[k]));
      else
        lone_write_latency(make_burst(1'b1, 1, line_address(1'(pc), bank, 503, 3), 0, 6,
                                      BURST_INCR), write_budget, 1'b0, $sformatf(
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
  bank = -1;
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
