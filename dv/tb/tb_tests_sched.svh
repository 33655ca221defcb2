// scheduler order: age cap and the turns of the pseudo-channels

function int ceil_half(int value);
  return (value + 1) / 2;
endfunction

// L of the age cap, in cycles, for an aged request that is the oldest of its PC
function int age_cap_bound(bit is_write);
  int column_turn;
  int close_time;
  int bound;
  column_turn = (timing.trtw > timing.wl + 2 + timing.twtr) ? timing.trtw :
      timing.wl + 2 + timing.twtr;
  close_time = timing.tccd + ((timing.trtp > timing.wl + 2 + timing.twr) ? timing.trtp :
      timing.wl + 2 + timing.twr);
  if (timing.tras > close_time) close_time = timing.tras;
  bound = 16 + ceil_half(column_turn + 2 * close_time + timing.trp + timing.trcd + 2 * timing.tfaw);
  if (is_write)
    bound += 16 + ceil_half(
        2 * close_time + timing.trp + timing.trcd + timing.tfaw + timing.rl + timing.wl
    );
  return bound;
endfunction

// Ownership of the watched bank by one aged read, from cycle E + AGE_CAP + 8 until its last
// column command: other requests place no ACT, PRE or first column command there, an ACT opens
// the owner's row and a PRE closes another row.
task check_owner(tb_line_request owner, longint from_cycle, string what);
  longint until_slot;
  int breaches;
  until_slot = owner.last_slot;
  breaches   = 0;
  foreach (order.bank_log[i]) begin
    tb_bank_event entry;
    entry = order.bank_log[i];
    if (entry.slot < 2 * from_cycle || entry.slot > until_slot) continue;
    if (entry.is_column) begin
      if (entry.request == owner || !entry.first) continue;
      breaches++;
      if (breaches <= 4)
        $display(
            "%s: %s of row %0d in slot %0d while the bank is owned",
            what,
            entry.col_cmd.name(),
            entry.row,
            entry.slot
        );
    end else if ((entry.row_cmd == ROW_ACT && entry.row != owner.location.row) ||
                 (entry.row_cmd != ROW_ACT && entry.row == owner.location.row)) begin
      breaches++;
      if (breaches <= 4)
        $display(
            "%s: %s of row %0d in slot %0d while the bank is owned",
            what,
            entry.row_cmd.name(),
            entry.row,
            entry.slot
        );
    end
  end
  expect_true(breaches == 0, $sformatf(
              "%s: %0d commands of other requests to the owned bank", what, breaches));
endtask

// One round: a hit stream of single-atom reads from one ID keeps a bank of PC0 busy on row 100,
// a lighter hit stream runs on the next bank, and reads to other rows of the first bank are sent
// some cycles apart so that they pass the age cap at different times. Each must issue within the
// age cap bound, in age order, and own the bank while it waits.
task age_cap_round(int bank, int count, int spacing);
  tb_burst aged[$];
  tb_line_request requests[$];
  longint entry_cycle[$];
  longint start_cycle;
  longint owner_from;
  longint previous_last;
  int bound;
  bit stream_done;
  bound = age_cap_bound(1'b0);
  order.watch_pc = 0;
  order.watch_bank = bank;
  order.bank_log.delete();
  stream_done = 1'b0;
  fork
    begin
      int n;
      n = 0;
      while (!stream_done) begin
        int stream_bank;
        stream_bank = (n % 4 == 3) ? (bank + 1) % num_banks : bank;
        send_read(make_burst(
                  1'b0,
                  (n % 4 == 3) ? 3 : 0,
                  line_address(
                      1'b0, stream_bank, 100, $urandom_range(0, 15)
                  ) + 32 * $urandom_range(
                      0, 1
                  ),
                  0,
                  5,
                  BURST_INCR
                  ));
        n++;
        while (ar_queue.size() > 1) @(posedge vif.clk);
      end
    end
    begin
      repeat (100) @(posedge vif.clk);
      for (int k = 0; k < count; k++) begin
        tb_burst burst;
        burst = make_burst(1'b0, 1 + k % 2, line_address(1'b0, bank, 200 + 100 * k, 3 + k), 0, 6,
                           BURST_INCR);
        send_read(burst);
        wait_accepted(burst);
        aged.push_back(burst);
        requests.push_back(order.reads[0][$]);
        repeat (spacing) @(posedge vif.clk);
      end
      foreach (aged[k]) wait_issued(aged[k], 4000);
      repeat (50) @(posedge vif.clk);
      stream_done = 1'b1;
    end
  join
  wait_idle(20000, "hit stream and aged reads");

  // A lone read enters in the second cycle after its AR. Each later read owns the bank from the
  // last column command of the one before it, and its bound starts there if that is later.
  previous_last = -1;
  foreach (aged[k]) begin
    longint aged_cycle;
    longint first_cycle;
    string  what;
    what = $sformatf("bank %0d aged read %0d of %0d", bank, k, count);
    entry_cycle.push_back(longint'(aged[k].t_request) + 2);
    aged_cycle = entry_cycle[k] + age_cap;
    owner_from = aged_cycle + 8;
    if (previous_last >= 0 && previous_last / 2 > aged_cycle) aged_cycle = previous_last / 2;
    if (previous_last >= 0 && previous_last / 2 + 1 > owner_from)
      owner_from = previous_last / 2 + 1;
    first_cycle = requests[k].first_slot / 2;
    $display("%s: AR cycle %0d, aged in cycle %0d, first RD in cycle %0d, bound %0d", what,
             aged[k].t_request, entry_cycle[k] + age_cap, first_cycle, aged_cycle + bound);
    expect_true(requests[k].first_slot >= 0 && first_cycle <= aged_cycle + bound, $sformatf(
                "%s: first RD in cycle %0d, bound cycle %0d", what, first_cycle, aged_cycle + bound
                ));
    if (k > 0)
      expect_true(requests[k-1].first_slot < requests[k].first_slot, $sformatf(
                  "%s issued before the older aged read", what));
    check_owner(requests[k], owner_from, what);
    previous_last = requests[k].last_slot;
  end
endtask

// age cap rounds on four banks with open paging and one with adaptive paging
task test_age_cap_order();
  default_settings();
  refresh_enable = 1'b0;
  age_cap = 64;
  apply_reset(10);
  initialize();
  order.start(age_cap);
  age_cap_round(0, 2, 24);
  age_cap_round(5, 2, 24);
  age_cap_round(num_banks - 1, 4, 8);
  age_cap_round(7, 4, 0);

  // the same under adaptive paging, where the stream's last hits carry auto-precharge
  page_policy = PAGE_ADAPTIVE;
  reg_write(REG_SCHED0, {16'(age_cap), 14'd0, 2'(page_policy)});
  age_cap_round(9, 3, 16);
  expect_true(order.read_firsts > 800, $sformatf(
              "%0d reads issued, the streams were too short", order.read_firsts));
endtask

// Reads and writes of both pseudo-channels, each needing its own ACT, arrive faster than the row
// bus can carry ACTs, with tRRD and tFAW low enough that each PC could take the bus every cycle.
// Then row hits of both fill the column bus. Refresh is off. Over every run of cycles in which
// both schedulers offer a command that the rules allow, the counts of the two must stay within
// one of each other.
task test_pc_fairness();
  default_settings();
  refresh_enable = 1'b0;
  page_policy = PAGE_CLOSED;
  timing.trrd = 2;
  timing.tfaw = 8;
  timing.tras = 8;
  timing.trc = 20;
  timing.trp = 6;
  timing.trcd = 6;
  apply_reset(10);
  initialize();
  order.start(age_cap);
  order.turns_on = 1'b1;

  // row bus
  fork
    for (int i = 0; i < 3000; i++) begin
      read_line(line_address(
                1'($urandom_range(
                    0, 1
                )),
                $urandom_range(
                    0, num_banks - 1
                ),
                $urandom_range(
                    0, 63
                ),
                $urandom_range(
                    0, 15)
                ), i % 4);
      while (ar_queue.size() > 4) @(posedge vif.clk);
    end
    for (int i = 0; i < 3000; i++) begin
      write_line(line_address(
                 1'($urandom_range(
                     0, 1
                 )),
                 $urandom_range(
                     0, num_banks - 1
                 ),
                 64 + $urandom_range(
                     0, 63
                 ),
                 $urandom_range(
                     0, 15)
                 ), 4 + i % 4);
      while (aw_queue.size() > 4) @(posedge vif.clk);
    end
  join
  wait_idle(40000, "ACT-bound traffic");
  $display(
      "pc fairness: both offered an allowed ACT in %0d cycles, longest run %0d, widest difference %0d",
      order.turns[0].cycles_held, order.turns[0].longest_run, order.turns[0].worst);
  expect_true(order.turns[0].cycles_held >= 1000, $sformatf(
              "both PCs offered allowed ACTs in only %0d cycles, the case needs 1000 or more",
              order.turns[0].cycles_held
              ));

  // column bus
  page_policy = PAGE_OPEN;
  reg_write(REG_SCHED0, {16'(age_cap), 14'd0, 2'(page_policy)});
  for (int i = 0; i < 4000; i++) begin
    read_line(line_address(1'($urandom_range(0, 1)), i % 4, 20, $urandom_range(0, 15)), i % 4);
    while (ar_queue.size() > 8) @(posedge vif.clk);
  end
  wait_idle(40000, "column-bound reads");
  $display(
      "pc fairness: both offered an allowed column command in %0d cycles, longest run %0d, widest difference %0d",
      order.turns[1].cycles_held, order.turns[1].longest_run, order.turns[1].worst);
  expect_true(order.turns[1].cycles_held >= 1000, $sformatf(
              "both PCs offered allowed column commands in only %0d cycles, the case needs 1000 or more",
              order.turns[1].cycles_held
              ));
  check_device_image();
endtask
