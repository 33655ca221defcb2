// per-line order and pipeline cases from the ordering models (DR-15 to DR-18)

// the handshake cycle is never zero, so a zero request time means not yet accepted
task wait_accepted(tb_burst burst, int limit = 2000);
  int waited;
  waited = 0;
  while (burst.t_request == 0 && waited < limit) begin
    @(posedge vif.clk);
    waited++;
  end
  expect_true(
      burst.t_request != 0, $sformatf(
      "%s to %h not accepted within %0d cycles", burst.is_write ? "AW" : "AR", burst.addr, limit));
endtask

// a write is posted, so its B can come before its last WR
task wait_issued(tb_burst burst, int limit = 5000);
  int waited;
  waited = 0;
  while (burst.last_column_slot < 0 && waited < limit) begin
    @(posedge vif.clk);
    waited++;
  end
  expect_true(burst.last_column_slot >= 0, $sformatf(
              "the %s to %h did not issue within %0d cycles",
              burst.is_write ? "write" : "read",
              burst.addr,
              limit
              ));
endtask

task wait_response(tb_burst burst, int limit = 5000);
  int waited;
  waited = 0;
  while (!burst.responded && waited < limit) begin
    @(posedge vif.clk);
    waited++;
  end
  expect_true(burst.responded, $sformatf(
              "no B for the write to %h within %0d cycles", burst.addr, limit));
endtask

// a full-line write whose strobes miss at least one byte of each atom it touches
function tb_burst partial_line_write(int unsigned id, longint unsigned address, bit [1:0] atoms);
  tb_burst burst;
  burst = make_burst(1'b1, id, address, 0, 6, BURST_INCR);
  for (int atom = 0; atom < ATOMS_PER_LINE; atom++) begin
    if (!atoms[atom]) begin
      burst.strb[0][32*atom+:32] = '0;
      continue;
    end
    burst.strb[0][32*atom+:32] = {$urandom, $urandom} | 32'h1;
    burst.strb[0][32*atom+$urandom_range(1, 31)] = 1'b0;
  end
  return burst;
endfunction

// Full writes followed by reads of their lines at gaps of 0 to 24 cycles, which moves the
// forward across the cycle in which the write issues. A write stream to other lines takes the
// WDB slots that the target writes free. Refresh stays off so that the write issue times repeat.
task test_dr15_forward_release();
  bit targets_done;
  int near;
  default_settings();
  refresh_enable = 1'b0;
  apply_reset(10);
  initialize();
  order.start(age_cap);
  targets_done = 1'b0;
  fork
    begin
      int n;
      n = 0;
      while (!targets_done) begin
        write_line(line_address(1'(n % 2), 6, 50, (n / 2) % 16), 2);
        n++;
        while (aw_queue.size() > 1) @(posedge vif.clk);
        repeat ($urandom_range(0, 3)) @(posedge vif.clk);
      end
    end
    begin
      for (int round = 0; round < 2; round++) begin
        for (int gap = 0; gap <= 24; gap++) begin
          for (int k = 0; k < 4; k++) begin
            longint unsigned target;
            tb_burst write_burst;
            tb_burst read_burst;
            target = line_address(1'(k % 2), 3, 40, 4 * (round % 4) + k);
            write_burst = make_burst(1'b1, 1, target, 0, 6, BURST_INCR);
            send_write(write_burst);
            wait_accepted(write_burst);
            repeat (gap) @(posedge vif.clk);
            read_burst = make_burst(1'b0, 3 + k, target, 0, 6, BURST_INCR);
            send_read(read_burst);
            wait_accepted(read_burst);
          end
        end
      end
      targets_done = 1'b1;
    end
  join
  wait_idle(20000, "forward against write release");
  near = order.forwarded_at_issue(6);
  $display("dr15: %0d reads forwarded, %0d of them as their write issued", order.forwarded, near);
  expect_true(near >= 8, $sformatf(
              "%0d reads forwarded as their write issued, the case needs 8 or more", near));
  check_device_image();
endtask

// A read enters an empty read queue right after the B of partial writes to its line, which wait
// for their bank to open.
task test_dr16_bypass_behind_write();
  int behind;
  start();
  order.start(age_cap);
  behind = 0;
  for (int trial = 0; trial < 48; trial++) begin
    longint unsigned target;
    tb_burst last_write;
    tb_burst read_burst;
    longint unsigned writes_before;
    bit pc;
    int bank;
    int row;
    int writes;
    pc = 1'(trial % 2);
    bank = 8 + trial % 4;
    row = 20 + trial;
    target = line_address(pc, bank, row, trial % 16);

    // bank closed, open to another row, or open to the target row
    case (trial % 3)
      1: read_line(line_address(pc, bank, row + 100, 0), 5);
      2: read_line(line_address(pc, bank, row, (trial + 1) % 16), 5);
      default: ;
    endcase
    wait_idle(5000, "bank setup");
    writes = 1 + trial % 3;
    for (int w = 0; w < writes; w++) begin
      last_write = partial_line_write(1, target, 2'($urandom_range(1, 3)));
      send_write(last_write);
    end
    wait_response(last_write);
    repeat ((trial / 3) % 3) @(posedge vif.clk);
    read_burst = make_burst(1'b0, 2, target, 0, 6, BURST_INCR);
    send_read(read_burst);
    wait_accepted(read_burst);
    writes_before = rules.write_commands;
    wait_idle(5000, "read behind writes");
    if (rules.write_commands != writes_before) behind++;
  end

  // the case needs a read that arrives while the writes still wait
  expect_true(behind >= 12, $sformatf(
              "%0d of 48 reads arrived before the last WR of their line", behind));
  $display("dr16: %0d of 48 reads arrived before the last WR of their line", behind);
  check_device_image();
endtask

// Two requests to one line, the second sent g cycles after the first, g = 0 to 8, so that the
// second enters as the first issues its last column command. A first write issues later than a
// first read, so the second request is sent 6 cycles later there.
task test_dr17_insert_at_issue();
  tb_burst firsts[$];
  tb_burst seconds[$];
  int kinds[$];
  int reached[4];
  start();
  order.start(age_cap);
  for (int kind = 0; kind < 4; kind++) begin
    reached[kind] = 0;
    for (int gap = 0; gap <= 8; gap++) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        longint unsigned target;
        tb_burst first;
        tb_burst second;
        target = line_address(1'(pc), 12, 60 + kind, gap);

        // keep the row open so that the first request issues within a few cycles
        read_line(line_address(1'(pc), 12, 60 + kind, 15), 7);
        wait_idle(5000, "open the row");
        case (kind)
          0: begin
            first  = partial_line_write(1, target, 2'b11);
            second = partial_line_write(2, target, 2'b11);
          end
          1: begin
            first  = make_burst(1'b0, 1, target, 0, 6, BURST_INCR);
            second = make_burst(1'b0, 2, target, 0, 6, BURST_INCR);
          end
          2: begin
            first  = partial_line_write(1, target, 2'b11);
            second = make_burst(1'b0, 2, target, 0, 6, BURST_INCR);
          end
          default: begin
            first  = make_burst(1'b0, 1, target, 0, 6, BURST_INCR);
            second = partial_line_write(2, target, 2'b11);
          end
        endcase
        if (first.is_write) send_write(first);
        else send_read(first);
        wait_accepted(first);
        repeat (gap + (first.is_write ? 6 : 0)) @(posedge vif.clk);
        if (second.is_write) send_write(second);
        else send_read(second);
        wait_accepted(second);
        wait_idle(5000, $sformatf("pair %0d at gap %0d", kind, gap));
        wait_issued(first);
        wait_issued(second);
        firsts.push_back(first);
        seconds.push_back(second);
        kinds.push_back(kind);

        // the pair is complete, so this read sees both writes
        read_line(target, 3);
        wait_idle(5000, "read after the pair");
      end
    end
  end
  check_device_image();

  // the second handshake 1 to 3 cycles ahead of the first's last command puts its insertion
  // at or next to that command
  foreach (firsts[i]) begin
    longint lead;
    lead = firsts[i].last_column_slot / 2 - longint'(seconds[i].t_request);
    if (firsts[i].last_column_slot >= 0 && lead >= 1 && lead <= 3) reached[kinds[i]]++;
  end
  for (int kind = 0; kind < 4; kind++) begin
    $display(
        "dr17: pair kind %0d, %0d pairs with the second handshake 1 to 3 cycles before the first's last command",
        kind, reached[kind]);
    expect_true(reached[kind] >= 2, $sformatf(
                "pair kind %0d: %0d pairs reached the case, 2 or more needed", kind, reached[kind]
                ));
  end
endtask

// Reads that hit open rows arrive in bursts of 1 to 4 with short gaps, so the pick runs every
// cycle and the read queue often empties. Every line request must issue exactly once.
task test_dr18_back_to_back_picks();
  bit [31:0] value;
  tb_burst burst;
  start();
  for (int pc = 0; pc < NUM_PC; pc++)
    for (int bank = 0; bank < 2; bank++) prefill_lines(line_address(1'(pc), bank, 30, 0), 16);
  order.start(age_cap);
  for (int i = 0; i < 2000; i++) begin
    int pc;
    int bank;
    int col;
    pc   = $urandom_range(0, 1);
    bank = $urandom_range(0, 1);
    col  = $urandom_range(0, 15);
    case ($urandom_range(
        0, 3
    ))
      0:
      burst = make_burst(
          1'b0,
          $urandom_range(
              0, 3
          ),
          line_address(
              1'(pc), bank, 30, col
          ) + 32 * $urandom_range(
              0, 1
          ),
          0,
          5,
          BURST_INCR
      );
      1:
      burst = make_burst(1'b0, $urandom_range(0, 3), line_address(1'b0, bank, 30, col), 1, 6,
                         BURST_INCR);
      default:
      burst = make_burst(1'b0, $urandom_range(0, 3), line_address(1'(pc), bank, 30, col), 0, 6,
                         BURST_INCR);
    endcase
    send_read(burst);
    if ($urandom_range(0, 3) == 0) begin
      wait_accepted(burst);
      repeat ($urandom_range(0, 6)) @(posedge vif.clk);
    end
    while (ar_queue.size() > 4) @(posedge vif.clk);
  end
  wait_idle(20000, "back-to-back picks");
  reg_read(REG_PHY_ERR, value);
  expect_true(value == 0, $sformatf("PHY_ERR %h after a read-only stream", value));
  expect_true(order.read_firsts >= 2000, $sformatf(
              "%0d reads reached the PHY, 2000 or more sent", order.read_firsts));
  $display("dr18: %0d column commands in the cycle after one of the same PC", order.back_to_back);
  expect_true(order.back_to_back >= 500, $sformatf(
              "%0d column commands back to back, the case needs 500 or more", order.back_to_back));
endtask

// Reads to one pseudo-channel arrive faster than they issue, mostly hits to two open rows and
// some misses to two more banks, so the queue holds several ready reads at every pick. The age
// cap is set out of reach, which leaves the plain oldest-first order.
task test_oldest_first_reads();
  default_settings();
  age_cap = 65535;
  apply_reset(10);
  initialize();
  order.start(age_cap);
  for (int i = 0; i < 1500; i++) begin
    int bank;
    int row;
    bank = $urandom_range(0, 3);
    row  = (bank < 2) ? 30 : 31 + $urandom_range(0, 1);
    read_line(line_address(1'b0, bank, row, $urandom_range(0, 15)), $urandom_range(0, 7));
    while (ar_queue.size() > 8) @(posedge vif.clk);
  end
  wait_idle(40000, "read backlog");
  $display("oldest first: %0d of %0d reads issued with another read ready", order.contested,
           order.read_firsts);
  expect_true(
      order.contested >= 500, $sformatf(
      "%0d reads issued with another read ready, the case needs 500 or more", order.contested));
endtask
