// helpers shared by the tests

task start(bit ecc = 1'b0);
  default_settings();
  ecc_mode = ecc;
  model.unwritten_known = !ecc;
  apply_reset(10);
  initialize();
endtask

function longint unsigned random_line_address();
  return ({$urandom, $urandom} % (capacity_bytes() / LINE_BYTES)) * LINE_BYTES;
endfunction

// a random burst that stays inside one 4 KB page
function tb_burst random_burst(bit is_write, longint unsigned base, int span_lines,
                               int max_len = 15);
  tb_burst burst;
  int kind;
  int size;
  int len;
  longint unsigned address;
  longint unsigned page;
  kind = $urandom_range(0, 9);
  size = $urandom_range(0, 6);
  if (kind < 2) begin
    len = $urandom_range(0, max_len);
    address = base + LINE_BYTES * $urandom_range(0, span_lines - 1) + $urandom_range(0, 63);
    burst = make_burst(is_write, $urandom_range(0, id_count - 1), address, len, size, BURST_FIXED);
  end else if (kind < 4) begin
    len = (2 << $urandom_range(0, 3)) - 1;
    address = base + LINE_BYTES * $urandom_range(0, span_lines - 1) + $urandom_range(0, 63);
    address = (address >> size) << size;
    burst = make_burst(is_write, $urandom_range(0, id_count - 1), address, len, size, BURST_WRAP);
  end else begin
    len = $urandom_range(0, max_len);
    address = base + LINE_BYTES * $urandom_range(0, span_lines - 1) + $urandom_range(0, 63);
    page = (address >> 12) << 12;
    while (address + (len + 1) * (1 << size) > page + 4096 && len > 0) len = len / 2;
    if (address + (1 << size) > page + 4096) address = page + 4096 - (1 << size);
    burst = make_burst(is_write, $urandom_range(0, id_count - 1), address, len, size, BURST_INCR);
  end
  if (is_write) burst.fill($urandom_range(0, 2) != 0);
  return burst;
endfunction

// writes are posted, so let the controller drain them before looking into the device
task settle_writes(int limit = 40000);
  longint last_write;
  int quiet;
  int waited;
  int quiet_cycles;

  // a lone write may wait for the age cap before write mode is entered
  quiet_cycles = 2 * age_cap + 200;
  last_write = rules.any_last_wr;
  quiet = 0;
  waited = 0;
  while (quiet < quiet_cycles && waited < limit) begin
    @(posedge vif.clk);
    waited++;
    quiet++;
    if (rules.any_last_wr != last_write) begin
      last_write = rules.any_last_wr;
      quiet = 0;
    end
  end
  expect_true(quiet >= quiet_cycles, "writes still issuing after the traffic completed");
endtask

// every byte the model holds is in the device
task check_device_image();
  int mismatches;
  mismatches = 0;
  settle_writes();
  model.retire();
  foreach (model.image[address]) begin
    tb_location_t location;
    tb_atom_t atom;
    longint unsigned line;
    int offset;
    line = address >> LINE_OFFSET_WIDTH;
    location = decode_line(line);
    offset = int'(address % LINE_BYTES);
    atom = device.read_atom(
        atom_key(location.pc, location.bank, location.row, 2 * location.col + offset / 32));
    if (atom.data[8*(offset%32)+:8] != model.image[address]) begin
      if (mismatches < 4)
        $display(
            "device byte %h holds %h, expected %h",
            address,
            atom.data[8*(offset%32)+:8],
            model.image[address]
        );
      mismatches++;
    end
  end
  expect_true(mismatches == 0, $sformatf("%0d bytes in the device differ from the model", mismatches
              ));
endtask

task expect_register(bit [11:0] address, bit [31:0] expected, string what);
  bit [31:0] value;
  reg_read(address, value);
  expect_true(value === expected, $sformatf("%s reads %h, expected %h", what, value, expected));
endtask

// wait until the device sees a row command of one kind
task wait_row_command(thb_row_cmd_e kind, int limit, string what);
  int waited;
  waited = 0;
  while (waited < limit) begin
    @(posedge vif.clk);
    waited++;
    if (vif.phy_req.row[0].cmd == kind || vif.phy_req.row[1].cmd == kind) break;
  end
  expect_true(waited < limit, $sformatf("no %s within %0d cycles (%s)", kind.name(), limit, what));
endtask

// wait until the device is in a power state
task wait_power(thb_power_e state, int limit, string what);
  int waited;
  waited = 0;
  while (rules.power != state && waited < limit) begin
    @(posedge vif.clk);
    waited++;
  end
  expect_true(rules.power == state, $sformatf(
              "not in %s within %0d cycles (%s)", state.name(), limit, what));
endtask

// bursts
task test_bursts();
  tb_burst burst;
  longint unsigned base;
  start();
  base = line_address(1'b0, 2, 77, 0);

  // every type and size, written then read back with the same and with full lines
  for (int kind = 0; kind < 3; kind++) begin
    for (int size = 0; size <= 6; size++) begin
      int lengths[$];
      if (kind == BURST_WRAP) lengths = '{1, 3, 7, 15};
      else lengths = '{0, 2, 15};
      foreach (lengths[i]) begin
        longint unsigned address;
        address = base + 4096 * ((kind * 7 + size) % 8) + 64 * $urandom_range(0, 40) +
            $urandom_range(0, 63);
        if (kind == BURST_WRAP) address = (address >> size) << size;
        if (kind == BURST_INCR && (address % 4096) + (lengths[i] + 1) * (1 << size) > 4096)
          address = (address >> 12) << 12;
        burst = make_burst(1'b1, i, address, lengths[i], size, 2'(kind));
        burst.fill(i % 2 == 0);
        send_write(burst);
        wait_idle(20000, "burst write");
        send_read(make_burst(1'b0, i + 1, address, lengths[i], size, 2'(kind)));
        send_read(make_burst(1'b0, i + 2, (address >> 6) << 6, 3, 6, BURST_INCR));
        wait_idle(20000, "burst read");
      end
    end
  end

  // 256-beat bursts
  burst = make_burst(1'b1, 5, base + 8 * 4096, 255, 4, BURST_INCR);
  burst.fill(1'b0);
  send_write(burst);
  wait_idle(40000, "256-beat write");
  send_read(make_burst(1'b0, 6, base + 8 * 4096, 255, 4, BURST_INCR));
  send_read(make_burst(1'b0, 6, base + 8 * 4096, 63, 6, BURST_INCR));
  burst = make_burst(1'b1, 7, base + 9 * 4096 + 128, 255, 6, BURST_FIXED);
  burst.fill(1'b0);
  send_write(burst);
  send_read(make_burst(1'b0, 8, base + 9 * 4096 + 128, 255, 6, BURST_FIXED));
  wait_idle(60000, "256-beat bursts");
  check_device_image();
endtask

// ordering
task test_ordering_same_id();
  longint unsigned lines[$];
  start();
  valid_gap_percent = 20;
  ready_percent = 70;
  for (int i = 0; i < 16; i++) lines.push_back(line_address(1'(i % 2), i % 4, 10 + i / 4, i % 16));
  foreach (lines[i]) write_line(lines[i], 3);
  wait_idle(20000, "initial writes");

  // reads of one ID to lines in different banks and rows return in AR order
  for (int round = 0; round < 6; round++) begin
    for (int i = 0; i < 24; i++) begin
      tb_burst burst;
      burst =
          make_burst(1'b0, 3, lines[$urandom_range(0, 15)], $urandom_range(0, 3), 6, BURST_INCR);
      if ($urandom_range(0, 3) == 0) begin
        burst.is_write = 1'b1;
        burst.len = 0;
        burst.fill($urandom_range(0, 1));
        send_write(burst);
      end else send_read(burst);
    end
    wait_idle(40000, "same-ID traffic");
  end
  check_device_image();
endtask

task test_ordering_mixed_ids();
  longint unsigned base;
  start();
  valid_gap_percent = 30;
  ready_percent = 60;
  base = line_address(1'b0, 0, 300, 0);
  for (int round = 0; round < 8; round++) begin
    for (int i = 0; i < 20; i++) begin
      tb_burst burst;
      burst = random_burst($urandom_range(0, 2) == 0, base, 64, 7);
      burst.id = $urandom_range(0, (id_count < 4) ? id_count - 1 : 3);
      if (burst.is_write) send_write(burst);
      else send_read(burst);
    end
    wait_idle(60000, "mixed-ID traffic");
  end

  // a read after the B of a write returns that write's data
  for (int i = 0; i < 16; i++) begin
    tb_burst burst;
    burst = make_burst(1'b1, i % id_count, base + 64 * i, 0, 6, BURST_INCR);
    send_write(burst);
    wait_idle(20000, "write before read");
    read_line(base + 64 * i, (i + 1) % id_count);
  end
  wait_idle(20000, "reads after B");
  check_device_image();
endtask

// acceptance of 64 read and 32 write bursts before any response (DR-8)
task test_dr08_outstanding_bursts();
  int waited;
  start();
  ready_percent = 0;
  for (int i = 0; i < 32; i++)
    send_write(
        make_burst(
        1'b1, i % id_count, line_address(1'(i % 2), i % num_banks, 900 + i, 0), 15, 6, BURST_INCR));
  for (int i = 0; i < 64; i++)
    send_read(
        make_burst(
        1'b0, i % id_count, line_address(1'(i % 2), i % num_banks, 1000 + i, 0), 15, 6, BURST_INCR
        ));
  waited = 0;
  while ((ar_count < 64 || aw_count < 32 || w_queue.size() != 0) && waited < 20000) begin
    @(posedge vif.clk);
    waited++;
  end
  expect_true(ar_count == 64 && aw_count == 32 && w_queue.size() == 0, $sformatf(
              "accepted %0d read and %0d write bursts (%0d W bursts left) without responses",
              ar_count,
              aw_count,
              w_queue.size()
              ));
  expect_true(r_beats == 0 && b_count == 0, "responses taken while ready was low");
  ready_percent = 100;
  wait_idle(60000, "outstanding bursts");
endtask

// DECERR, SLVERR before init, exclusive access
task test_errors();
  tb_burst burst;
  longint unsigned high;
  default_settings();
  apply_reset(10);

  // requests before init
  model.error_mode = 1'b1;
  model.error_mode_resp = RESP_SLVERR;
  high = capacity_bytes();
  for (int i = 0; i < 4; i++) begin
    write_line(line_address(1'(i % 2), i, 3, i), i);
    read_line(line_address(1'(i % 2), i, 3, i), i);
  end
  if (high < 64'h1_0000_0000) begin
    write_line(high, 1);
    read_line(high + 64 * 5, 2);
  end
  wait_idle(20000, "requests before init");
  expect_true(rules.commands_seen == 0, "DRAM commands issued before init");
  initialize();

  // above the capacity after init
  if (high < 64'h1_0000_0000) begin
    longint unsigned previous;
    previous = rules.col_commands;
    for (int i = 0; i < 6; i++) begin
      burst = make_burst(1'b1, i, high + 4096 * i, 3, 6, BURST_INCR);
      send_write(burst);
      send_read(make_burst(1'b0, i, high + 4096 * i + 64, 1, 5, BURST_INCR));
    end
    wait_idle(20000, "DECERR requests");
    repeat (50) @(posedge vif.clk);
    expect_true(rules.col_commands == previous, "DECERR request reached the DRAM");
  end

  // exclusive accesses are normal accesses answered with OKAY
  for (int i = 0; i < 4; i++) begin
    burst = make_burst(1'b1, i, line_address(1'b1, i, 9, i), 0, 6, BURST_INCR);
    burst.lock = 1'b1;
    send_write(burst);
    wait_idle(20000, "exclusive write");
    burst = make_burst(1'b0, i, line_address(1'b1, i, 9, i), 0, 6, BURST_INCR);
    burst.lock = 1'b1;
    send_read(burst);
  end
  wait_idle(20000, "exclusive reads");
  check_device_image();
endtask

// random traffic with gaps and backpressure
task test_random();
  longint unsigned base;

  // the seed also picks the page policy, the refresh mode and power-down
  default_settings();
  page_policy = thb_page_e'($urandom_range(0, 2));
  refresh_per_bank = 1'($urandom_range(0, 1));
  pd_enable = ($urandom_range(0, 2) == 0);
  pd_idle = $urandom_range(4, 40);
  apply_reset(10);
  initialize();
  valid_gap_percent = $urandom_range(0, 40);
  ready_percent = $urandom_range(40, 100);
  $display("random: page policy %s, %s refresh, power-down %0d, gaps %0d%%, ready %0d%%",
           page_policy.name(), refresh_per_bank ? "per-bank" : "all-bank", pd_enable,
           valid_gap_percent, ready_percent);

  for (int round = 0; round < 5; round++) begin
    base = (round % 2 == 0) ?
        line_address(1'b0, $urandom_range(0, num_banks - 1), $urandom_range(0, 200), 0) :
        random_line_address() & ~64'hFFF;
    for (int i = 0; i < 40; i++) begin
      tb_burst burst;
      if ($urandom_range(0, 3) == 0) base = random_line_address() & ~64'hFFF;
      burst = random_burst($urandom_range(0, 2) == 0, base, 64, 15);
      if (burst.is_write) send_write(burst);
      else send_read(burst);
      if ($urandom_range(0, 9) == 0) repeat ($urandom_range(1, 40)) @(posedge vif.clk);

      // live scheduler registers change under traffic
      if (round == 3 && i == 20) begin
        page_policy = thb_page_e'($urandom_range(0, 2));
        reg_write(REG_SCHED0, {16'($urandom_range(8, 512)), 14'd0, 2'(page_policy)});
        reg_write(REG_SCHED1, {10'd0, 6'($urandom_range(8, 32)), 1'b0, 7'(2), 1'b0, 7'(8)});
      end
    end
    wait_idle(30000, "random traffic");
  end
  check_device_image();
endtask

// random traffic in ECC mode over a region whose check bits were written first
task test_random_ecc();
  longint unsigned base;
  start(1'b1);
  valid_gap_percent = $urandom_range(0, 30);
  ready_percent = $urandom_range(50, 100);
  base = line_address(1'b0, $urandom_range(0, num_banks - 1), $urandom_range(0, 200), 0);
  prefill_lines(base, 128);
  for (int round = 0; round < 4; round++) begin
    for (int i = 0; i < 40; i++) begin
      tb_burst burst;
      burst = random_burst($urandom_range(0, 1) == 0, base + 4096 * $urandom_range(0, 1), 64, 7);
      if (burst.is_write) send_write(burst);
      else send_read(burst);
      if ($urandom_range(0, 9) == 0) repeat ($urandom_range(1, 40)) @(posedge vif.clk);
    end
    wait_idle(30000, "random ECC traffic");
  end
  check_device_image();
endtask

// write data at an odd and an even WL, from either slot, with ECC and RMW traffic
task test_write_latency_slots();
  longint unsigned base;
  int wl_values[2] = '{7, 10};
  int rl_values[2] = '{15, 20};
  for (int pass = 0; pass < 2; pass++) begin
    default_settings();
    timing.wl = wl_values[pass];
    timing.rl = rl_values[pass];
    ecc_mode = 1'b1;
    model.unwritten_known = 1'b0;
    apply_reset(10);
    initialize();
    $display("write latency pass %0d: WL %0d RL %0d", pass, timing.wl, timing.rl);
    valid_gap_percent = $urandom_range(0, 30);
    ready_percent = $urandom_range(50, 100);
    base = line_address(1'b0, $urandom_range(0, num_banks - 1), $urandom_range(0, 200), 0);
    prefill_lines(base, 64);
    for (int i = 0; i < 80; i++) begin
      tb_burst burst;
      burst = random_burst($urandom_range(0, 1) == 0, base, 64, 7);
      if (burst.is_write) send_write(burst);
      else send_read(burst);
    end
    wait_idle(30000, "odd and even WL traffic");
    check_device_image();
  end
endtask

// reset under traffic, then init and an access in the first cycle it is allowed (DR-10)
task restart_and_access(string what);
  int waited;
  bit done;
  longint unsigned irq_cycle;
  apply_reset(4);

  // a request offered in the first cycle after reset is refused until init, then gets SLVERR
  model.error_mode = 1'b1;
  model.error_mode_resp = RESP_SLVERR;
  read_line(line_address(1'b0, 1, 1, 1), 1);
  wait_idle(2000, {what, ": request before init"});

  // reads offered in every cycle across INIT_DONE
  phy_ready_level = 1'b0;
  program_registers();
  reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
  reg_write(REG_CTRL, ctrl_value(1'b1, 1'b1));
  rules.init_start = longint'(cycle) + 1;
  done = 1'b0;
  fork
    begin
      repeat (reset_hold_cycles + 40) @(posedge vif.clk);
      phy_ready_level = 1'b1;
    end
    begin
      waited = 0;
      while (!done && waited < 20000) begin
        if (ar_queue.size() < 2) read_line(line_address(1'b1, 2, 2, waited % 16), 2);
        @(posedge vif.clk);
        waited++;
      end
    end
    begin
      // irq follows INIT_DONE by up to two registers, so requests just before it may be served
      while (vif.irq !== 1'b1 && waited < 20000) @(posedge vif.clk);
      irq_cycle = cycle;
      model.relax_errors_since(cycle - 3);
      model.first_served = '1;
      model.error_either = 1'b1;
      repeat (2) @(posedge vif.clk);
      model.error_mode   = 1'b0;
      model.error_either = 1'b0;
      write_line(line_address(1'b1, 2, 2, 2), 3);
      repeat (10) @(posedge vif.clk);
      done = 1'b1;
    end
  join
  expect_true(vif.irq === 1'b1, {what, ": init done interrupt never came"});
  read_line(line_address(1'b1, 2, 2, 2), 3);
  read_line(line_address(1'b0, 3, 3, 3), 4);
  wait_idle(20000, {what, ": first accesses after init"});
  expect_true(model.writes_done != 0, {what, ": no write completed after init"});
  expect_true(model.first_served <= irq_cycle, $sformatf(
              "%s: first read served was accepted in cycle %0d, INIT_DONE seen on irq in cycle %0d",
              what,
              model.first_served,
              irq_cycle
              ));
  check_device_image();
endtask

task reset_traffic(int lines);
  for (int i = 0; i < lines; i++) begin
    if (i % 3 == 0) read_line(line_address(1'(i % 2), i % num_banks, 40 + i, i % 16), i);
    else write_line(line_address(1'(i % 2), i % num_banks, 40 + i, i % 16), i);
  end
endtask

task test_dr10_reset_in_refresh();
  start();
  timing.trefi = 800;
  reg_write(REG_CTRL, ctrl_value(1'b0, 1'b0));
  repeat (200) @(posedge vif.clk);
  reg_write(REG_TIM6, 32'(timing.trefi));
  reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
  reset_traffic(48);
  wait_row_command(ROW_REF, 4000, "reset during REF");
  repeat (3) @(posedge vif.clk);
  restart_and_access("reset during REF");
endtask

task test_dr10_reset_in_writes();
  start();
  reset_traffic(64);
  repeat (40) @(posedge vif.clk);
  restart_and_access("reset during writes");
endtask

task test_dr10_reset_in_self_refresh();
  start();
  write_line(line_address(1'b0, 1, 5, 5), 1);
  wait_idle(10000, "write before self-refresh");
  sr_request = 1'b1;
  reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
  wait_power(PWR_SELF_REF, 5000, "self-refresh entry");
  repeat (20) @(posedge vif.clk);
  sr_request = 1'b0;
  restart_and_access("reset during self-refresh");
endtask

// refresh falling due under a page-hit stream (DR-1)
task hit_stream(int bank, int row, int count, bit writes);
  for (int i = 0; i < count; i++) begin
    longint unsigned address;
    address = line_address(1'b0, bank, row, i % 16);
    if (writes && i % 2 == 1) write_line(address, 1);
    else read_line(address, 0);
    while (ar_queue.size() + aw_queue.size() > 4) @(posedge vif.clk);
  end
  wait_idle(20000, "hit stream");
endtask

task refresh_under_hits(bit per_bank);
  bit [31:0] status;
  int reported;
  default_settings();
  refresh_per_bank = per_bank;
  timing.trefi = per_bank ? 1200 : 800;
  refresh_postpone = 4;
  apply_reset(10);
  initialize();
  for (int i = 0; i < 16; i++) write_line(line_address(1'b0, 3, 20, i), 2);
  wait_idle(10000, "hit stream setup");
  hit_stream(3, 20, 1500, 1'b1);
  expect_true(rules.refresh_commands[0] >= 2, $sformatf(
              "only %0d refreshes on PC0 under the stream", rules.refresh_commands[0]));
  expect_true(rules.max_debt_seen[0] >= refresh_postpone, $sformatf(
              "the stream never made refresh urgent (debt reached %0d)", rules.max_debt_seen[0]));
  $display("refresh under hits (%s): %0d refreshes on PC0, debt reached %0d, limit %0d",
           per_bank ? "per-bank" : "all-bank", rules.refresh_commands[0], rules.max_debt_seen[0],
           refresh_postpone);

  // the debt in STATUS follows the model within the phase of its interval counter
  reg_read(REG_STATUS, status);
  reported = int'($signed(status[12:8]));
  expect_true(reported >= rules.debt[0] - 1 && reported <= rules.debt[0] + 1, $sformatf(
              "STATUS.DEBT0 %0d, model %0d", reported, rules.debt[0]));
endtask

task test_dr01_refresh_under_hits();
  refresh_under_hits(1'b0);
  refresh_under_hits(1'b1);
endtask

// refresh stops when REF_EN is cleared and resumes when it is set
task test_refresh_enable();
  longint unsigned earlier;
  start();
  refresh_enable = 1'b0;
  reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
  rules.refresh_stop_slot = 2 * (longint'(cycle) + 2);
  for (int i = 0; i < 600; i++) begin
    read_line(line_address(1'(i % 2), i % num_banks, 7, i % 16), 1);
    while (ar_queue.size() > 4) @(posedge vif.clk);
  end
  wait_idle(20000, "traffic without refresh");
  repeat (4000) @(posedge vif.clk);
  earlier = rules.refresh_commands[0] + rules.refresh_commands[1];
  refresh_enable = 1'b1;
  reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
  rules.refresh_stop_slot = -1;

  // the debt may have been pulled in to its limit, so allow that many intervals and one more
  for (int waited = 0; waited < (refresh_pull_in + 2) * timing.trefi / 2; waited++) begin
    @(posedge vif.clk);
    if (rules.refresh_commands[0] + rules.refresh_commands[1] > earlier) break;
  end
  expect_true(rules.refresh_commands[0] + rules.refresh_commands[1] > earlier,
              "no refresh after REF_EN was set again");
endtask

// partial ECC writes (DR-2)
task prefill_lines(longint unsigned base, int count);
  for (int i = 0; i < count; i++) write_line(base + 64 * i, i % id_count);
  wait_idle(20000, "prefill");
  settle_writes();
endtask

task test_dr02_lone_partial_write();
  tb_burst burst;
  longint unsigned address;
  start(1'b1);
  address = line_address(1'b1, 4, 33, 7);
  prefill_lines(address, 1);
  repeat (100) @(posedge vif.clk);
  burst = make_burst(1'b1, 1, address + 5, 0, 2, BURST_INCR);
  send_write(burst);
  wait_idle(5000, "lone partial write");
  repeat (300) @(posedge vif.clk);
  read_line(address, 2);
  wait_idle(5000, "read after the partial write");
  check_device_image();
endtask

task test_dr02_narrow_write_burst();
  tb_burst burst;
  longint unsigned address;
  start(1'b1);
  address = line_address(1'b0, 6, 12, 4);
  prefill_lines(address, 4);
  burst = make_burst(1'b1, 1, address, 31, 3, BURST_INCR);
  burst.fill(1'b1);
  send_write(burst);
  wait_idle(10000, "narrow write burst");
  send_read(make_burst(1'b0, 2, address, 3, 6, BURST_INCR));
  wait_idle(10000, "read after the narrow burst");
  check_device_image();
endtask

task test_dr02_strided_partial_writes();
  longint unsigned base;
  start(1'b1);
  base = line_address(1'b0, 0, 50, 0);
  prefill_lines(base, 48);
  for (int i = 0; i < 24; i++) begin
    tb_burst burst;
    burst = make_burst(1'b1, 1, base + 128 * i + 8 * (i % 8), 0, 3, BURST_INCR);
    send_write(burst);
    read_line(base + 128 * i + 64, 2);
    read_line(base + 64 * ((i * 7) % 48), 3);
  end
  wait_idle(20000, "strided partial writes");
  for (int i = 0; i < 48; i++) read_line(base + 64 * i, 4);
  wait_idle(20000, "read back");
  check_device_image();
endtask

// an aged request against a hit stream to the same bank (DR-3)
task aged_against_stream(bit aged_is_write);
  longint unsigned target;
  int waited;
  int previous;
  default_settings();
  age_cap = 64;
  apply_reset(10);
  initialize();
  target = line_address(1'b0, 5, 200, 3);
  for (int i = 0; i < 16; i++) write_line(line_address(1'b0, 5, 100, i), 1);
  wait_idle(10000, "stream setup");

  // keep the stream going in the background while the aged request waits
  fork
    begin
      for (int i = 0; i < 600; i++) begin
        if (aged_is_write) read_line(line_address(1'b0, 5, 100, i % 16), 0);
        else write_line(line_address(1'b0, 5, 100, i % 16), 0);
        while (ar_queue.size() + aw_queue.size() > 4) @(posedge vif.clk);
      end
    end
    begin
      repeat (100) @(posedge vif.clk);
      previous = aged_is_write ? int'(model.writes_done) : int'(model.reads_done);
      if (aged_is_write) write_line(target, 5);
      else read_line(target, 5);
      waited = 0;
      while (waited < 3000) begin
        @(posedge vif.clk);
        waited++;
        if (aged_is_write && rules.last_wr_row[0][5] == 200) break;
        if (!aged_is_write && model.reads_done > previous) break;
      end
      expect_true(waited < 3000, $sformatf(
                  "aged %s to bank 5 row 200 did not issue within 3000 cycles",
                  aged_is_write ? "write" : "read"
                  ));
    end
  join
  wait_idle(40000, "stream and aged request");
  read_line(target, 6);
  wait_idle(10000, "read of the aged line");
endtask

task test_dr03_aged_write();
  aged_against_stream(1'b1);
endtask

task test_dr03_aged_read();
  aged_against_stream(1'b0);
endtask

task test_dr03_staging_starvation();
  longint unsigned base;
  start(1'b1);
  reg_write(REG_SCHED0, {16'd32, 14'd0, 2'(PAGE_OPEN)});
  base = line_address(1'b1, 7, 60, 0);
  prefill_lines(base, 16);

  // an older partial write waits behind a read of its line while younger partial writes queue
  for (int round = 0; round < 4; round++) begin
    read_line(base, 1);
    send_write(make_burst(1'b1, 2, base + 4, 0, 2, BURST_INCR));
    for (int i = 1; i < 12; i++)
    send_write(make_burst(1'b1, 3, base + 64 * i + 16, 0, 3, BURST_INCR));
    for (int i = 0; i < 8; i++) read_line(line_address(1'b1, 7, 61 + i, i), 4);
    wait_idle(20000, "staging starvation round");
  end
  for (int i = 0; i < 16; i++) read_line(base + 64 * i, 5);
  wait_idle(20000, "read back");
endtask

// WDB-wide watermark under a read stream (DR-4)
task test_dr04_wdb_watermark();
  longint unsigned base;
  start();
  base = line_address(1'b0, 0, 400, 0);
  fork
    for (int i = 0; i < 48; i++) write_line(base + 64 * i, 1);
    for (int i = 0; i < 400; i++) begin
      read_line(random_line_address(), 2);
      while (ar_queue.size() > 4) @(posedge vif.clk);
    end
  join
  wait_idle(20000, "writes under reads");
  expect_true(model.writes_done == 48, $sformatf("%0d of 48 B responses", model.writes_done));
  check_device_image();
endtask

// PRE and PREA against reads of the same bank (DR-5)
task test_dr05_pre_against_read();
  default_settings();
  timing.trefi = 700;
  refresh_postpone = 2;
  apply_reset(10);
  initialize();
  for (int i = 0; i < 800; i++) begin
    int bank;
    bank = $urandom_range(0, 3);
    read_line(line_address(
              1'($urandom_range(0, 1)), bank, $urandom_range(0, 2), $urandom_range(0, 15)), i % 4);
    while (ar_queue.size() > 8) @(posedge vif.clk);
  end
  wait_idle(40000, "hits and misses under refresh");
endtask

// same-cycle read and write of one line (DR-12)
task test_dr12_same_cycle_read_write();
  start();
  for (int offset = -2; offset <= 3; offset++) begin
    for (int i = 0; i < 4; i++) begin
      longint unsigned address;
      tb_burst write_burst;
      address = line_address(1'(i % 2), 9, 70 + offset + 2, i);
      write_line(address, 1);
      wait_idle(10000, "setup write");
      write_burst = make_burst(1'b1, 2, address, 0, 6, BURST_INCR);
      if (offset < 0) begin
        read_line(address, 3);
        repeat (-offset) @(posedge vif.clk);
        send_write(write_burst);
      end else begin
        send_write(write_burst);
        repeat (offset) @(posedge vif.clk);
        read_line(address, 3);
      end
      wait_idle(10000, "same-cycle pair");
      read_line(address, 4);
      wait_idle(10000, "read after B");
    end
  end
endtask

// aged reads and writes both waiting (DR-13)
task test_dr13_aged_both_modes();
  default_settings();
  age_cap = 16;
  apply_reset(10);
  initialize();
  valid_gap_percent = 10;
  for (int i = 0; i < 600; i++) begin
    longint unsigned address;
    address = line_address(1'b0, $urandom_range(0, 1), $urandom_range(0, 3), $urandom_range(0, 15));
    if ($urandom_range(0, 1)) write_line(address, 1);
    else read_line(address, 2);
    while (ar_queue.size() + aw_queue.size() > 16) @(posedge vif.clk);
  end
  wait_idle(40000, "aged reads and writes");
  check_device_image();
endtask

// W beats with no strobe (DR-14)
task test_dr14_zero_strobe_beat();
  tb_burst burst;
  longint unsigned base;
  start();
  base = line_address(1'b1, 2, 90, 0);
  prefill_lines(base, 8);
  burst = make_burst(1'b1, 1, base, 7, 6, BURST_INCR);
  for (int beat = 1; beat <= 7; beat += 2) burst.strb[beat] = '0;
  send_write(burst);
  burst = make_burst(1'b1, 2, base + 64, 3, 6, BURST_INCR);
  for (int beat = 0; beat <= 3; beat++) burst.strb[beat] = '0;
  send_write(burst);
  wait_idle(10000, "zero-strobe writes");
  send_read(make_burst(1'b0, 3, base, 7, 6, BURST_INCR));
  wait_idle(10000, "read back");
  check_device_image();
endtask

// a write alone on an idle channel, from its W handshake to its first WR
task lone_write_latency(tb_burst burst, int budget, bit rmw, string what);
  tb_location_t location;
  longint unsigned handshake;
  longint unsigned read_cycle;
  longint unsigned write_cycle;
  int waited;
  location = decode_line(longint'(burst.addr) >> LINE_OFFSET_WIDTH);
  expect_true(!rules.open[location.pc][location.bank], $sformatf(
              "%s: bank %0d of PC%0d is open before the write", what, location.bank, location.pc));
  send_write(burst);

  // sample on the falling edge, so that the W handshake of the previous rising edge and the PHY
  // command that the device takes at the next one have both settled
  while (w_queue.size() != 0) @(negedge vif.clk);
  handshake = cycle - 1;

  read_cycle = 0;
  write_cycle = 0;
  waited = 0;
  while (write_cycle == 0 && waited < 4 * age_cap + 400) begin
    @(negedge vif.clk);
    waited++;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      thb_col_slot_t command;
      command = vif.phy_req.col[s];
      if (command.pc == location.pc) begin
        if (command.cmd inside {COL_RD, COL_RDA} && read_cycle == 0) read_cycle = cycle;
        if (command.cmd inside {COL_WR, COL_WRA} && write_cycle == 0) write_cycle = cycle;
      end
    end
  end

  $display("%s: W handshake in cycle %0d, first WR %0d cycles later, budget %0d", what, handshake,
           write_cycle - handshake, budget);
  expect_true(write_cycle != 0, $sformatf("%s: no WR within %0d cycles", what, waited));
  expect_true(
      write_cycle != 0 && write_cycle - handshake <= budget, $sformatf(
      "%s: WR %0d cycles after the W handshake, budget %0d", what, write_cycle - handshake, budget
      ));
  if (rmw)
    expect_true(read_cycle != 0 && read_cycle < write_cycle, $sformatf(
                "%s: no RMW read ahead of the WR", what));
  else expect_true(read_cycle == 0, $sformatf("%s: a read issued for a full-line write", what));
  wait_idle(4000, what);
endtask

// The first two cases keep refresh off and check the bounds without refresh. The sweeps after
// them run with refresh on and check the bounds for a debt at or below zero.
task test_lone_write_latency();
  longint unsigned address;

  // full line without ECC
  default_settings();
  refresh_enable = 1'b0;
  apply_reset(10);
  initialize();
  repeat (100) @(posedge vif.clk);
  address = line_address(1'b0, 3, 21, 5);
  lone_write_latency(make_burst(1'b1, 1, address, 0, 6, BURST_INCR), (timing.trcd + 1) / 2 + 12,
                     1'b0, "full-line write");
  read_line(address, 2);
  wait_idle(4000, "read of the full line");
  check_device_image();

  // partial line with ECC, where closed paging leaves the prefilled bank closed
  default_settings();
  refresh_enable = 1'b0;
  page_policy = PAGE_CLOSED;
  ecc_mode = 1'b1;
  model.unwritten_known = 1'b0;
  apply_reset(10);
  initialize();
  address = line_address(1'b1, 6, 40, 9);
  prefill_lines(address, 1);
  repeat (100) @(posedge vif.clk);
  lone_write_latency(make_burst(1'b1, 3, address + 5, 0, 2, BURST_INCR),
                     (timing.rl + timing.trcd + 1) / 2 + 20, 1'b1, "partial ECC write");
  read_line(address, 4);
  wait_idle(4000, "read of the merged line");
  check_device_image();

  // refresh on, requests swept around pull-ins
  lone_requests_around_refresh(1'b0, 1'b0);
  lone_requests_around_refresh(1'b1, 1'b0);
  lone_requests_around_refresh(1'b0, 1'b1);
  lone_requests_around_refresh(1'b1, 1'b1);
endtask

// CATTRIP (DR-9 and writes in flight)
task cattrip_and_drain(string what);
  bit [31:0] status;
  int polls;
  cattrip_level = 1'b1;
  polls = 0;
  status = '0;
  while (!status[STATUS_SHUT_DONE] && polls < 5000) begin
    reg_read(REG_STATUS, status);
    polls++;
  end
  expect_true(status[STATUS_SHUTDOWN] && status[STATUS_SHUT_DONE], $sformatf(
              "%s: STATUS %h, shutdown not completed", what, status));
  rules.stopped = 1'b1;
  wait_idle(20000, {what, ": drain"});
  check_device_image();

  // new requests are refused and nothing more reaches the device
  for (int i = 0; i < 4; i++) begin
    write_line(line_address(1'(i % 2), i, 7, i), 1);
    read_line(line_address(1'(i % 2), i, 7, i), 2);
  end
  wait_idle(20000, {what, ": requests after shutdown"});
  repeat (200) @(posedge vif.clk);
  reg_read(REG_INT_STATUS, status);
  expect_true(status[IRQ_CATTRIP], $sformatf("%s: CATTRIP interrupt not set (%h)", what, status));
endtask

task test_cattrip_writes_in_flight();
  start();
  for (int i = 0; i < 40; i++)
    write_line(line_address(1'(i % 2), i % num_banks, 300 + i, i % 16), i);
  repeat (30) @(posedge vif.clk);
  expect_true(
      aw_count != 0 && rules.write_commands < 2 * aw_count, $sformatf(
      "no write in flight at CATTRIP (%0d accepted, %0d WR seen)", aw_count, rules.write_commands));
  cattrip_and_drain("CATTRIP with writes in flight");
endtask

task test_dr09_cattrip_self_refresh();
  start();
  prefill_lines(line_address(1'b0, 1, 8, 0), 4);
  sr_request = 1'b1;
  reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
  wait_power(PWR_SELF_REF, 5000, "self-refresh entry");
  repeat (10) @(posedge vif.clk);
  read_line(line_address(1'b0, 1, 8, 1), 1);
  write_line(line_address(1'b0, 1, 8, 2), 2);
  while (ar_count == 0 || aw_count == 0) @(posedge vif.clk);
  cattrip_and_drain("CATTRIP in self-refresh");

  // with nothing pending the channel stays in self-refresh
  start();
  sr_request = 1'b1;
  reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
  wait_power(PWR_SELF_REF, 5000, "self-refresh entry");
  cattrip_and_drain("CATTRIP in idle self-refresh");
  expect_true(rules.power == PWR_SELF_REF,
              "channel left self-refresh after CATTRIP with nothing pending");
endtask

task test_dr09_cattrip_power_down();
  default_settings();
  pd_enable = 1'b1;
  pd_idle   = 16;
  apply_reset(10);
  initialize();
  prefill_lines(line_address(1'b1, 2, 8, 0), 4);
  wait_power(PWR_POWER_DOWN, 5000, "power-down entry");
  repeat (4) @(posedge vif.clk);
  read_line(line_address(1'b1, 2, 8, 1), 1);
  write_line(line_address(1'b1, 2, 8, 2), 2);
  while (ar_count == 0 || aw_count == 0) @(posedge vif.clk);
  cattrip_and_drain("CATTRIP in power-down");

  // with nothing pending the channel leaves power-down, closes the banks and stops
  wait_idle(1000, "idle before the second CATTRIP");
  pd_enable = 1'b1;
  apply_reset(10);
  initialize();
  prefill_lines(line_address(1'b1, 3, 8, 0), 2);
  wait_power(PWR_POWER_DOWN, 5000, "power-down entry");
  cattrip_and_drain("CATTRIP in idle power-down");
  expect_true(rules.power == PWR_ACTIVE, "channel stayed in power-down after CATTRIP");
  for (int b = 0; b < num_banks; b++)
    expect_true(!rules.open[0][b] && !rules.open[1][b], $sformatf(
                "bank %0d left open at shutdown", b));
endtask

// ECC errors on reads
function bit [ATOM_WIDTH-1:0] codeword_mask(int codeword, bit [63:0] flips);
  bit [ATOM_WIDTH-1:0] mask;
  mask = '0;
  mask[64*codeword+:64] = flips;
  return mask;
endfunction

function longint unsigned device_key(longint unsigned address);
  tb_location_t location;
  location = decode_line(address >> LINE_OFFSET_WIDTH);
  return atom_key(
      location.pc, location.bank, location.row, 2 * location.col + int'((address % 64) / 32)
  );
endfunction

// error log address of one codeword, as thb_err_addr_t
function bit [31:0] error_address(longint unsigned address);
  tb_location_t location;
  location = decode_line(address >> LINE_OFFSET_WIDTH);
  return {
    4'd0,
    location.pc,
    5'(location.bank),
    15'(location.row),
    5'(2 * location.col + int'((address % 64) / 32)),
    2'((address % 32) / 8)
  };
endfunction

function bit [63:0] random_flips(int bits);
  bit [63:0] flips;
  flips = '0;
  while ($countones(flips) < bits) flips[$urandom_range(0, 63)] = 1'b1;
  return flips;
endfunction

task test_ecc_errors();
  longint unsigned base;
  bit [63:0] flips;
  bit [31:0] value;
  start(1'b1);
  base = line_address(1'b1, 11, 123, 5);
  prefill_lines(base, 4);

  // one flipped bit is corrected and counted
  flips = random_flips(1);
  device.flip(device_key(base + 8), codeword_mask(1, flips));
  model.add_fault(base + 8, FAULT_SINGLE, flips);
  read_line(base, 1);
  wait_idle(5000, "corrected read");
  expect_register(REG_CE_COUNT, 32'd1, "CE_COUNT");
  expect_register(REG_CE_ADDR, error_address(base + 8), "CE_ADDR");

  // two flipped bits give SLVERR with the data as read
  flips = random_flips(2);
  device.flip(device_key(base + 64 + 32 + 24), codeword_mask(3, flips));
  model.add_fault(base + 64 + 32 + 24, FAULT_DOUBLE, flips);
  read_line(base + 64, 2);
  send_read(make_burst(1'b0, 3, base + 64, 0, 5, BURST_INCR));
  send_read(make_burst(1'b0, 3, base + 64 + 32, 0, 5, BURST_INCR));
  wait_idle(5000, "uncorrectable read");
  expect_register(REG_UE_COUNT, 32'd2, "UE_COUNT after two reads of one bad codeword");
  expect_register(REG_UE_ADDR, error_address(base + 64 + 32 + 24), "UE_ADDR");
  reg_read(REG_INT_STATUS, value);
  expect_true(value[IRQ_CE] && value[IRQ_UE], $sformatf("INT_STATUS %h after CE and UE", value));

  // a full write replaces the bad codeword
  write_line(base + 64, 4);
  wait_idle(5000, "overwrite");
  model.faults.delete((base + 64 + 32 + 24) >> 3);
  read_line(base + 64, 5);
  wait_idle(5000, "read after overwrite");
  expect_register(REG_UE_COUNT, 32'd2, "UE_COUNT after the overwrite");
endtask

// double-bit error on the read of a read-modify-write (DR-11)
task test_dr11_rmw_double_bit();
  bit [31:0] value;
  longint unsigned base;
  bit [63:0] flips;
  tb_burst burst;
  start(1'b1);
  base = line_address(1'b0, 13, 321, 2);
  prefill_lines(base, 2);

  // the bad codeword is not covered by the write, so it is poisoned
  flips = random_flips(2);
  device.flip(device_key(base), codeword_mask(0, flips));
  model.add_fault(base, FAULT_DOUBLE, flips);
  burst = make_burst(1'b1, 1, base + 16, 0, 3, BURST_INCR);
  send_write(burst);
  wait_idle(5000, "partial write over a bad codeword");
  repeat (200) @(posedge vif.clk);
  expect_register(REG_RMW_UE_COUNT, 32'd1, "RMW_UE_COUNT");
  expect_register(REG_RMW_UE_ADDR, error_address(base), "RMW_UE_ADDR");
  reg_read(REG_INT_STATUS, value);
  expect_true(value[IRQ_RMW_UE], $sformatf("INT_STATUS %h after an RMW read with a UE", value));
  read_line(base, 2);
  wait_idle(5000, "read of the poisoned line");

  // the bad codeword is overwritten completely, so nothing is poisoned
  flips = random_flips(2);
  device.flip(device_key(base + 64 + 8), codeword_mask(1, flips));
  model.add_fault(base + 64 + 8, FAULT_DOUBLE, flips);
  burst = make_burst(1'b1, 1, base + 64 + 8, 0, 3, BURST_INCR);
  send_write(burst);
  wait_idle(5000, "partial write covering a bad codeword");
  repeat (200) @(posedge vif.clk);
  expect_register(REG_RMW_UE_COUNT, 32'd2, "RMW_UE_COUNT");
  expect_register(REG_RMW_UE_ADDR, error_address(base + 64 + 8), "RMW_UE_ADDR");
  read_line(base + 64, 3);
  wait_idle(5000, "read of the rewritten line");
endtask

// partial ECC write after a queued read of the same line
task test_rmw_read_collision();
  longint unsigned base;
  start(1'b1);
  base = line_address(1'b1, 14, 222, 9);
  prefill_lines(base, 1);
  for (int i = 0; i < 8; i++) begin
    tb_burst burst;
    longint unsigned accepted;

    // the read waits behind a row miss in its bank, so it is queued when the write arrives
    read_line(line_address(1'b1, 14, 223 + i, 0), 2);
    burst = make_burst(1'b0, 1, base, 0, 6, BURST_INCR);
    burst.strict_old = 1'b1;
    send_read(burst);
    accepted = ar_count + 2;
    while (ar_count < accepted) @(posedge vif.clk);
    repeat (3) @(posedge vif.clk);
    send_write(make_burst(1'b1, 3, base + 8 * i + 1, 0, 0, BURST_INCR));
    wait_idle(5000, "read then partial write");
    read_line(base, 4);
    wait_idle(5000, "read after the partial write");
  end
  check_device_image();
endtask

// TEMP change while refreshes are postponed
task test_temp_change_postponed();
  bit done;
  int changes;
  bit [TEMP_WIDTH-1:0] codes[4];
  default_settings();
  for (int code = 0; code < NUM_TEMP_CODES; code++) temp_rate[code] = thb_rate_e'(code % 5);
  apply_reset(10);
  initialize();
  codes = '{3'd4, 3'd1, 3'd3, 3'd2};
  done = 1'b0;
  changes = 0;
  fork
    begin
      int i;
      i = 0;
      while (!done) begin
        read_line(line_address(1'(i % 2), i % num_banks, 10 + (i / 64) % 4, i % 16), 1);
        i++;
        while (ar_queue.size() > 8) @(posedge vif.clk);
      end
    end
    begin
      foreach (codes[k]) begin
        int waited;
        waited = 0;
        while (rules.debt[0] < 2 && rules.debt[1] < 2 && waited < 30000) begin
          @(posedge vif.clk);
          waited++;
        end
        if (rules.debt[0] >= 2 || rules.debt[1] >= 2) changes++;
        temp_level = codes[k];
        repeat (1000) @(posedge vif.clk);
      end
      done = 1'b1;
    end
  join
  wait_idle(20000, "traffic across TEMP changes");
  expect_true(changes == 4, $sformatf(
              "only %0d of 4 TEMP changes came with a refresh postponed", changes));
  $display("TEMP changes: debt reached %0d and %0d, limit %0d", rules.max_debt_seen[0],
           rules.max_debt_seen[1], refresh_postpone);
endtask

// power-down and self-refresh entry and exit
task test_power_states();
  bit [31:0] status;
  default_settings();
  pd_enable = 1'b1;
  pd_idle   = 20;
  apply_reset(10);
  initialize();
  prefill_lines(line_address(1'b0, 0, 5, 0), 4);
  for (int round = 0; round < 3; round++) begin
    wait_power(PWR_POWER_DOWN, 4000, "power-down entry");
    repeat (10 * round + 3) @(posedge vif.clk);
    reg_read(REG_STATUS, status);
    expect_true(status[5:4] == 2'd1, $sformatf("STATUS.POWER %0d in power-down", status[5:4]));
    read_line(line_address(1'b0, 0, 5, round), 1);
    wait_idle(4000, "read out of power-down");
  end
  sr_request = 1'b1;
  reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
  wait_power(PWR_SELF_REF, 5000, "self-refresh entry");
  repeat (400) @(posedge vif.clk);
  reg_read(REG_STATUS, status);
  expect_true(status[5:4] == 2'd2, $sformatf("STATUS.POWER %0d in self-refresh", status[5:4]));
  sr_request = 1'b0;
  reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
  wait_row_command(ROW_SRX, 2000, "self-refresh exit");
  read_line(line_address(1'b0, 0, 5, 3), 2);
  write_line(line_address(1'b0, 0, 5, 1), 2);
  wait_idle(4000, "traffic after self-refresh");
  check_device_image();
endtask

// parity reports and stray read data
task test_parity_reports();
  bit [31:0] value;
  bit [63:0] flips;
  longint unsigned base;
  default_settings();
  apply_reset(10);
  initialize();
  @(posedge vif.clk);
  par_wd_pulse = 2'b10;
  par_ca_pulse = 2'b01;
  repeat (3) @(posedge vif.clk);
  par_rd_pulse = 2'b11;
  repeat (3) @(posedge vif.clk);
  par_ca_pulse = 2'b11;
  repeat (3) @(posedge vif.clk);
  expect_register(REG_PAR_CA_COUNT, 32'd3, "PAR_CA_COUNT");
  expect_register(REG_PAR_WD_COUNT, 32'd1, "PAR_WD_COUNT");
  expect_register(REG_PAR_RD_COUNT, 32'd2, "PAR_RD_COUNT");
  reg_read(REG_PAR_FIRST, value);
  expect_true(value[0] && value[5:4] == 2'd1 && value[9:8] == 2'b01, $sformatf("PAR_FIRST %h", value
              ));

  // the stamp counts from the release of rst_n, whose first cycle may count as 0 or 1
  reg_read(REG_PAR_STAMP, value);
  expect_true(
      longint'(value) >= parity_first_cycle - longint'(release_cycle) - 1 &&
              longint'(value) <= parity_first_cycle - longint'(release_cycle) + 1,
      $sformatf(
      "PAR_STAMP %0d, first report %0d cycles after the release (%0d, %0d)",
      value,
      parity_first_cycle - longint'(release_cycle),
      parity_first_cycle,
      release_cycle
      ));
  reg_read(REG_INT_STATUS, value);
  expect_true(value[IRQ_PAR_CA] && value[IRQ_PAR_WD] && value[IRQ_PAR_RD], $sformatf(
              "INT_STATUS %h after parity reports", value));
  reg_write(REG_INT_STATUS, 32'h1FF);

  // without ECC a flipped bit is returned as stored and nothing is logged
  base = line_address(1'b0, 5, 17, 3);
  prefill_lines(base, 1);
  model.retire();
  flips = random_flips(2);
  device.flip(device_key(base + 40), codeword_mask(1, flips));
  for (int b = 0; b < 8; b++) model.image[base+40+b] ^= flips[8*b+:8];
  read_line(base, 1);
  wait_idle(4000, "read of flipped data without ECC");
  expect_register(REG_CE_COUNT, 32'd0, "CE_COUNT without ECC");
  expect_register(REG_UE_COUNT, 32'd0, "UE_COUNT without ECC");

  // one cycle of stray data on PC1 counts once
  stray_read_pulse = 2'b10;
  repeat (10) @(posedge vif.clk);
  reg_read(REG_PHY_ERR, value);
  expect_true(value[15:0] == 1 && value[17:16] == 2'b10, $sformatf(
              "PHY_ERR %h after stray data", value));
  reg_read(REG_INT_STATUS, value);
  expect_true(value[IRQ_PHY_ERR], $sformatf("INT_STATUS %h after stray data", value));
  read_line(line_address(1'b1, 1, 1, 1), 1);
  wait_idle(4000, "read after stray data");
endtask
