// refresh against the scheduler: the review cases DR-27 to DR-31

// requests of a pseudo-channel to one bank still waiting for their first column command
function int waiting_in_bank(int pc, int bank);
  int count;
  count = 0;
  foreach (order.reads[pc][i])
  if (order.reads[pc][i].location.bank == bank && order.reads[pc][i].first_slot < 0) count++;
  foreach (order.writes[pc][i])
  if (order.writes[pc][i].location.bank == bank && order.writes[pc][i].first_slot < 0) count++;
  return count;
endfunction

// ACTs and PREs to the watched bank from a slot on, up to a slot
function void count_row_commands(longint from_slot, longint to_slot, output int acts,
                                 output int pres);
  acts = 0;
  pres = 0;
  foreach (order.bank_log[i]) begin
    if (order.bank_log[i].is_column) continue;
    if (order.bank_log[i].slot < from_slot || order.bank_log[i].slot > to_slot) continue;
    if (order.bank_log[i].row_cmd == ROW_ACT) acts++;
    else pres++;
  end
endfunction

// A request to the bank is starved when its first column command comes only once it is aged.
task check_not_starved(tb_line_request request, longint entry, string what);
  longint first_cycle;
  first_cycle = (request.first_slot < 0) ? -1 : request.first_slot / 2;
  $display("%s: entered cycle %0d, aged %0d, first column command in cycle %0d", what, entry,
           entry + age_cap, first_cycle);
  expect_true(first_cycle >= 0 && first_cycle < entry + age_cap, $sformatf(
              "%s: no column command to its bank until it was aged (entered %0d, first column command %0d, AGE_CAP %0d)",
              what,
              entry,
              first_cycle,
              age_cap
              ));
endtask

// DR-27, read mode: a staged write W to row 5 of bank 2 and younger reads to row 9 of the closed
// bank. A light hit stream to bank 7 keeps reads waiting, so read mode holds. The reads follow W
// closely, or once W has had time for its ACT. W itself may wait for the age cap, which the mode
// rules allow, so only the reads are checked for starvation.
task staged_write_in_read_mode(int delay);
  tb_burst write_burst;
  tb_burst read_bursts[$];
  tb_line_request write_request;
  tb_line_request read_requests[$];
  longint write_entry;
  longint first_slot;
  int acts;
  int pres;
  bit stream_done;
  string what;
  what = $sformatf(
      "staged write and younger reads to another row in read mode, reads %0d cycles behind", delay);
  default_settings();
  refresh_enable = 1'b0;
  age_cap = 1000;
  apply_reset(10);
  initialize();
  order.start(age_cap, 1'b0);
  order.watch_pc   = 0;
  order.watch_bank = 2;
  order.bank_log.delete();
  stream_done = 1'b0;
  fork
    begin
      int n;
      n = 0;
      while (!stream_done) begin
        send_read(make_burst(1'b0, 0, line_address(1'b0, 7, 100, 4 * (n % 4)), 3, 6, BURST_INCR));
        n++;
        while (ar_queue.size() > 1 || model.outstanding_reads > 6) @(posedge vif.clk);
      end
    end
    begin
      repeat (100) @(posedge vif.clk);
      write_burst = make_burst(1'b1, 2, line_address(1'b0, 2, 5, 0), 0, 6, BURST_INCR);
      send_write(write_burst);
      while (w_queue.size() != 0) @(negedge vif.clk);
      write_entry   = longint'(cycle);
      write_request = request_of(write_burst);
      repeat (delay) @(posedge vif.clk);
      for (int i = 0; i < 4; i++) begin
        read_bursts.push_back(make_burst(1'b0, 3, line_address(1'b0, 2, 9, i), 0, 6, BURST_INCR));
        send_read(read_bursts[i]);
      end
      foreach (read_bursts[i]) begin
        wait_accepted(read_bursts[i]);
        read_requests.push_back(request_of(read_bursts[i]));
      end
      expect_true(write_request != null, {what, ": no line request for W"});
      if (write_request != null)
        fork
          aged_first_command(write_request, write_entry, {what, ", W"});
        join_none
      foreach (read_requests[i]) begin
        automatic int k = i;
        if (read_requests[k] != null)
          fork
            aged_first_command(read_requests[k], longint'(read_bursts[k].t_request) + 2, $sformatf(
                               "%s, read %0d", what, k), 1'b0, 6000);
          join_none
      end
      wait fork;
      repeat (50) @(posedge vif.clk);
      stream_done = 1'b1;
    end
  join
  wait_idle(8000, what);

  // how often the bank turned before anything issued to it
  first_slot = -1;
  if (write_request != null) first_slot = write_request.first_slot;
  foreach (read_requests[i])
    if (read_requests[i] != null && read_requests[i].first_slot >= 0 &&
      (first_slot < 0 || read_requests[i].first_slot < first_slot))
      first_slot = read_requests[i].first_slot;
  count_row_commands(2 * write_entry, first_slot, acts, pres);
  $display("%s: %0d ACTs and %0d PREs to bank 2 before its first column command in cycle %0d",
           what, acts, pres, first_slot / 2);
  foreach (read_requests[i])
    if (read_requests[i] != null)
      check_not_starved(read_requests[i], longint'(read_bursts[i].t_request) + 2, $sformatf(
                        "%s, read %0d", what, i));
  read_line(line_address(1'b0, 2, 5, 0), 4);
  wait_idle(4000, {what, ", read back"});
  check_device_image();
endtask

// DR-27, deadlock form: an aged write R waits for a staging register in write mode. Per-bank
// refresh, and the last bank owed in the round is opened just before the debt rise with a long
// tRAS, so that its urgent REFSB holds the bank for about 100 cycles. R goes to that bank and
// ages while it is held. Another bank is opened to row 7, so that a read Q to its row 9 cannot
// issue before it ages, and twelve writes to row 5 of that bank follow Q and take every staging
// register while R is passed over. The interval is doubled to keep U below it.
task aged_write_without_register();
  tb_burst aged_burst;
  tb_burst q_burst;
  tb_burst holders[$];
  tb_line_request aged;
  tb_line_request q_request;
  longint aged_entry;
  longint q_handshake;
  longint last_holder;
  longint refsb_slot;
  int held_bank;
  int other_bank;
  int owed;
  int waited;
  string what;
  what = "aged write waiting for a staging register";
  default_settings();
  refresh_per_bank = 1'b1;
  refresh_postpone = 1;
  refresh_pull_in = 0;
  age_cap = 40;
  wr_high = 32;
  wdb_high = 32;
  timing.tras = 200;
  timing.trc = 220;
  timing.trefi = 6630;
  apply_reset(10);
  initialize();
  order.start(age_cap, 1'b0);
  start_response_watch();

  // the round comes down to one bank
  waited = 0;
  owed = 0;
  held_bank = -1;
  while (waited < 8000) begin
    owed = 0;
    for (int b = 0; b < num_banks; b++)
    if (!rules.refreshed_in_round[0][b]) begin
      owed++;
      held_bank = b;
    end
    if (owed == 1) break;
    @(posedge vif.clk);
    waited++;
  end
  expect_true(owed == 1, {what, ": the round never came down to one bank"});
  other_bank = (held_bank + 3) % num_banks;
  order.watch_pc = 0;
  order.watch_bank = other_bank;
  order.bank_log.delete();

  // open the held bank just before the rise, R just after it
  wait_phase(0, -3, 2);
  read_line(line_address(1'b0, held_bank, 100, 0), 1);
  repeat (6) @(posedge vif.clk);
  aged_burst = make_burst(1'b1, 2, line_address(1'b0, held_bank, 101, 3), 0, 6, BURST_INCR);
  send_write(aged_burst);
  while (w_queue.size() != 0) @(negedge vif.clk);
  aged_entry = longint'(cycle);
  aged = request_of(aged_burst);

  // Q once R is aged, then the holders, which enter no earlier than Q
  while (longint'(cycle) < aged_entry + age_cap - 8) @(posedge vif.clk);
  read_line(line_address(1'b0, other_bank, 7, 0), 1);
  while (longint'(cycle) < aged_entry + age_cap + 2) @(posedge vif.clk);
  q_burst = make_burst(1'b0, 3, line_address(1'b0, other_bank, 9, 0), 0, 6, BURST_INCR);
  send_read(q_burst);
  wait_accepted(q_burst);
  q_handshake = longint'(q_burst.t_request);
  q_request   = request_of(q_burst);
  for (int i = 0; i < 12; i++) begin
    holders.push_back(make_burst(1'b1, 4, line_address(1'b0, other_bank, 5, i + 1), 0, 6, BURST_INCR
                      ));
    send_write(holders[i]);
  end
  while (w_queue.size() != 0) @(negedge vif.clk);
  last_holder = longint'(cycle) - 1;
  expect_true(aged != null && q_request != null, {what, ": no line request"});
  fork
    if (aged != null) aged_first_command(aged, aged_entry, {what, ", R"}, 1'b1, 6000);
    if (q_request != null)
      aged_first_command(q_request, q_handshake + 2, {what, ", Q"}, 1'b1, 6000);
  join
  wait_idle(8000, what);

  // the case needs the holders in while R was still held for the REFSB
  refsb_slot = rules.last_refsb[0][held_bank];
  $display(
      "%s: bank %0d held, R entered %0d, Q AR %0d, last holder W %0d, REFSB to bank %0d in cycle %0d, Q first column %0d, R first column %0d",
      what, held_bank, aged_entry, q_handshake, last_holder, held_bank, refsb_slot / 2,
      q_request == null ? -1 : q_request.first_slot / 2, aged == null ? -1 : aged.first_slot / 2);
  expect_true(refsb_slot / 2 > last_holder + 2, {
              what, ": the REFSB issued before the holders were in, so the case was not built"});
  expect_true(q_request != null && q_request.first_slot / 2 > last_holder + 2, {
              what, ": Q issued before the holders were in, so the case was not built"});
  for (int i = 0; i < 12; i++) read_line(line_address(1'b0, other_bank, 5, i + 1), 5);
  read_line(line_address(1'b0, held_bank, 101, 3), 5);
  wait_idle(8000, {what, ", read back"});
  check_device_image();
endtask

task test_dr27_act_pre_alternation();
  staged_write_in_read_mode(2);
  staged_write_in_read_mode(40);
  aged_write_without_register();
endtask

// DR-28: an urgent refresh carried just before a read becomes aged. Every refresh is urgent at
// the debt rise, and the read R to row 300 becomes aged at a sweep of offsets from the rise. A
// hit stream to row 100 of its bank starts 20 cycles before R, so that R waits while every older
// read is done. In per-bank mode R goes to the last bank owed in the round. A refresh carried
// shortly before cycle a counts towards the bound.
int refresh_just_before;
bit hit_stream_on;

task hit_stream_reads(int bank);
  int n;
  n = 0;
  while (hit_stream_on) begin
    send_read(make_burst(
              1'b0,
              (n % 4 == 3) ? 3 : 0,
              line_address(
                  1'b0, bank, 100, $urandom_range(0, 15)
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
endtask

task aged_after_refresh(bit per_bank, int offsets[$]);
  string mode;
  mode = per_bank ? $sformatf("per-bank, tRFCSB %0d", timing.trfcsb) : "all-bank";
  foreach (offsets[k]) begin
    tb_burst aged_burst;
    tb_line_request aged;
    longint aged_cycle;
    longint latest;
    int latest_bank;
    int bank;
    string what;
    what = $sformatf("%s, read aged %0d cycles after the rise", mode, offsets[k]);
    bank = 5;

    // per-bank: the round comes down to one bank
    if (per_bank) begin
      int waited;
      int owed;
      waited = 0;
      owed   = 0;
      while (waited < 8000) begin
        owed = 0;
        for (int b = 0; b < num_banks; b++)
        if (!rules.refreshed_in_round[0][b]) begin
          owed++;
          bank = b;
        end
        if (owed == 1) break;
        @(posedge vif.clk);
        waited++;
      end
      expect_true(owed == 1, {what, ": the round never came down to one bank"});
    end
    wait_phase(0, offsets[k] - age_cap - 2 - 20, 2);
    hit_stream_on = 1'b1;
    fork
      hit_stream_reads(bank);
    join_none
    repeat (20) @(posedge vif.clk);
    aged_burst = make_burst(1'b0, 1, line_address(1'b0, bank, 300 + k, 7), 0, 6, BURST_INCR);
    send_read(aged_burst);
    wait_accepted(aged_burst);
    aged = request_of(aged_burst);
    expect_true(aged != null, {what, ": no line request"});
    if (aged != null) begin
      aged_first_command(aged, longint'(aged_burst.t_request) + 2, what, per_bank);

      // the latest refresh of the PC carried before cycle a
      aged_cycle = longint'(aged_burst.t_request) + 2 + age_cap;
      latest = -1;
      latest_bank = -1;
      foreach (refresh_slots[0][i]) begin
        if (refresh_slots[0][i] < 2 * aged_cycle && refresh_slots[0][i] > latest) begin
          latest = refresh_slots[0][i];
          latest_bank = refresh_banks[0][i];
        end
      end
      $display(
          "%s: bank %0d, latest %s before cycle a in cycle a - %0d, first column command at a + %0d",
          what, bank, per_bank ? $sformatf("REFSB (bank %0d)", latest_bank) : "REF",
          aged_cycle - latest / 2, aged.first_slot / 2 - aged_cycle);
      if (latest >= 0 && aged_cycle - latest / 2 <= ((per_bank ? timing.trfcsb : timing.trfc) + 1) / 2
          && (!per_bank || latest_bank == bank) && aged.first_slot / 2 >= aged_cycle)
        refresh_just_before++;
    end
    hit_stream_on = 1'b0;
    wait_idle(6000, what);
  end
endtask

task test_dr28_refresh_before_aged();
  int offsets[$];
  int cases;
  refresh_just_before = 0;
  cases = 0;

  // all-bank
  default_settings();
  refresh_postpone = 1;
  refresh_pull_in = 0;
  age_cap = 64;
  apply_reset(10);
  initialize();
  order.start(age_cap, 1'b0);
  start_response_watch();
  offsets = '{2, 6, 10, 14, 15, 16, 18, 22, 26, 30, 40};
  cases += offsets.size();
  aged_after_refresh(1'b0, offsets);

  // per-bank, REFSB to the read's own bank, reference tRFCSB and the 600 slots of DR-23
  for (int setting = 0; setting < 2; setting++) begin
    default_settings();
    refresh_per_bank = 1'b1;
    refresh_postpone = 1;
    refresh_pull_in = 0;
    age_cap = 64;
    if (setting == 1) timing.trfcsb = 600;
    apply_reset(10);
    initialize();
    order.start(age_cap, 1'b0);
    start_response_watch();
    offsets = '{2, 6, 10, 14, 15, 18, 26};
    cases += offsets.size();
    aged_after_refresh(1'b1, offsets);
  end
  $display(
      "refresh carried within half its tRFC or tRFCSB before cycle a, read still waiting at a: %0d of %0d runs",
      refresh_just_before, cases);
  expect_true(refresh_just_before > 0, "no refresh was carried just before a read became aged");
endtask

// DR-29: per-bank mode, write mode, staged writes to open rows of four banks, then twelve writes
// to the last bank owed in the round and more writes to the four banks. Every refresh is urgent
// at the debt rise, and the traffic starts at a sweep of offsets from it. While a write to one of
// the four banks waits, a gap without a WR of PC0 longer than a register's turnaround (8 cycles,
// section Age cap) and the selection bound P means that the writes to the refreshed bank held
// every staging register. The gap is measured until a REFSB to another bank is carried.
int longest_write_gap;

task write_stall_run(int offset);
  int last_bank;
  int others[4];
  int owed;
  int waited;
  int gap;
  int gap_limit;
  longint gap_end;
  longint first_write;
  longint refsb_cycle;
  bit measuring;
  bit done;
  string what;
  default_settings();
  refresh_per_bank = 1'b1;
  refresh_postpone = 1;
  refresh_pull_in  = 0;
  apply_reset(10);
  initialize();
  order.start(age_cap, 1'b0);
  gap_limit = 8 + order.window;

  // the round comes down to one bank
  waited = 0;
  owed = 0;
  last_bank = -1;
  while (waited < 8000) begin
    owed = 0;
    for (int b = 0; b < num_banks; b++)
    if (!rules.refreshed_in_round[0][b]) begin
      owed++;
      last_bank = b;
    end
    if (owed == 1) break;
    @(posedge vif.clk);
    waited++;
  end
  expect_true(owed == 1, "the round never came down to one bank");
  for (int i = 0; i < 4; i++) others[i] = (last_bank + 1 + i) % num_banks;
  what = $sformatf("writes to bank %0d after its REFSB, traffic %0d cycles from the rise",
                   last_bank, offset);
  for (int i = 0; i < 4; i++) read_line(line_address(1'b0, others[i], 20, 15), 1);
  wait_idle(2000, {what, ", row opening reads"});
  expect_true(!rules.refreshed_in_round[0][last_bank], {what, ": the owed bank was refreshed early"
              });

  wait_phase(0, offset, 2);
  for (int i = 0; i < 12; i++) write_line(line_address(1'b0, others[i%4], 20, i / 4), 2);
  for (int i = 0; i < 12; i++) write_line(line_address(1'b0, last_bank, 40, i), 3);
  for (int i = 0; i < 24; i++) write_line(line_address(1'b0, others[i%4], 20, 3 + i / 4), 4);

  gap = 0;
  gap_end = -1;
  first_write = -1;
  refsb_cycle = -1;
  measuring = 1'b1;
  done = 1'b0;
  longest_write_gap = 0;
  waited = 0;
  while (!axi_idle() && waited < 6000) begin
    bit wrote;
    bit other_waiting;
    @(negedge vif.clk);
    waited++;
    wrote = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      thb_col_slot_t column;
      thb_row_slot_t row;
      column = vif.phy_req.col[s];
      row = vif.phy_req.row[s];
      if (column.cmd inside {COL_WR, COL_WRA} && column.pc == 1'b0) wrote = 1'b1;
      if (row.cmd == ROW_REFSB && row.pc == 1'b0) begin
        if (int'(row.bank) == last_bank) refsb_cycle = longint'(cycle) - 1;
        else measuring = 1'b0;
      end
    end
    other_waiting = 1'b0;
    foreach (order.writes[0][i])
    if (order.writes[0][i].location.bank != last_bank && order.writes[0][i].first_slot < 0)
      other_waiting = 1'b1;
    if (wrote && first_write < 0) first_write = longint'(cycle) - 1;
    if (wrote) gap = 0;
    else if (measuring && first_write >= 0 && other_waiting) begin
      gap++;
      if (gap > longest_write_gap) begin
        longest_write_gap = gap;
        gap_end = longint'(cycle) - 1;
      end
    end
  end
  wait_idle(6000, what);
  $display(
      "%s: REFSB to bank %0d in cycle %0d, first WR %0d, longest gap without a WR while writes to other banks waited %0d cycles ending in cycle %0d, limit %0d",
      what, last_bank, refsb_cycle, first_write, longest_write_gap, gap_end, gap_limit);
  expect_true(refsb_cycle >= 0, {what, ": no REFSB to the owed bank during the traffic"});
  expect_true(longest_write_gap <= gap_limit, $sformatf(
              "%s: no WR for %0d cycles while writes to other banks waited, limit %0d",
              what,
              longest_write_gap,
              gap_limit
              ));
  for (int i = 0; i < 12; i++) read_line(line_address(1'b0, last_bank, 40, i), 5);
  wait_idle(4000, {what, ", read back"});
  check_device_image();
endtask

task test_dr29_write_stall_after_refsb();
  int offsets[$];
  offsets = '{-16, -10, -4, 2, 8};
  foreach (offsets[k]) write_stall_run(offsets[k]);
endtask

// DR-30: per-bank mode, adaptive paging, one single-atom read every 3 cycles to banks 0 to 14 of
// PC0 in turn, each to a new row, so that an ACT issues every 6 slots and bank 15 is never used.
// The checker fails any debt past POSTPONE, and the worst debt is checked here as well.
task test_dr30_refsb_behind_acts();
  longint unsigned acts_before;
  int reads;
  int bank15_refreshes;
  bit [31:0] status;
  bit running;
  default_settings();
  refresh_per_bank = 1'b1;
  page_policy = PAGE_ADAPTIVE;
  refresh_enable = 1'b1;
  apply_reset(10);
  initialize();
  order.start(age_cap, 1'b0);
  start_response_watch();
  reads = 2400;
  running = 1'b1;
  worst_debt[0] = 0;
  worst_debt[1] = 0;
  fork
    track_debt(running);
    begin
      for (int i = 0; i < reads; i++) begin
        send_read(make_burst(
                  1'b0,
                  i % 8,
                  line_address(
                      1'b0, i % 15, 20 + i / 15, i % 16
                  ) + 32 * (i % 2),
                  0,
                  5,
                  BURST_INCR
                  ));
        repeat (3) @(posedge vif.clk);
      end
      wait_idle(8000, "reads every 3 cycles");
      running = 1'b0;
    end
  join
  reg_read(REG_STATUS, status);
  bank15_refreshes = 0;
  foreach (refresh_banks[0][i]) if (refresh_banks[0][i] == 15) bank15_refreshes++;
  $display(
      "reads every 3 cycles to banks 0 to 14: %0d REFSBs on PC0, %0d of them to bank 15, worst debt %0d (checker %0d), POSTPONE %0d, STATUS %h",
      refresh_banks[0].size(), bank15_refreshes, worst_debt[0], rules.max_debt_seen[0],
      refresh_postpone, status);
  expect_true(
      rules.max_debt_seen[0] <= refresh_postpone && worst_debt[0] <= refresh_postpone, $sformatf(
      "refresh debt of PC0 reached %0d, POSTPONE %0d", rules.max_debt_seen[0], refresh_postpone));
endtask

// DR-31: per-bank mode with the largest tRFCSB the register holds. Banks b and c are opened
// first, so that the closed banks take the round and b and c are owed last, as open free banks.
// Every other bank then gets a read, so that it is busy or open when the next round starts. The
// bank of the last REFSB sits out the first pick, which leaves b as the only closed free bank,
// and its REFSB waits tRFCSB from its previous one. The checker fails a debt past POSTPONE and a
// bank refreshed twice in one round.
function int refsb_repeats(int pc);
  int count;
  count = 0;
  for (int i = 2; i < refresh_banks[pc].size(); i++)
  if (refresh_banks[pc][i] >= 0 && refresh_banks[pc][i] == refresh_banks[pc][i-2] &&
      refresh_banks[pc][i-1] != refresh_banks[pc][i])
    count++;
  return count;
endfunction

task test_dr31_refsb_round();
  int bank_b;
  int bank_c;
  int owed;
  int waited;
  int repeats;
  bit running;
  string what;
  what = "per-bank round ending b, c with tRFCSB 1023";
  default_settings();
  refresh_per_bank = 1'b1;
  refresh_postpone = 1;
  refresh_pull_in = 0;
  timing.trfcsb = 1023;
  apply_reset(10);
  initialize();
  order.start(age_cap, 1'b0);
  start_response_watch();
  running = 1'b1;
  worst_debt = '{default: 0};
  fork
    track_debt(running);
  join_none
  bank_b = 3;
  bank_c = num_banks - 3;

  // open b and c
  read_line(line_address(1'b0, bank_b, 50, 0), 1);
  read_line(line_address(1'b0, bank_c, 60, 0), 2);
  wait_idle(2000, {what, ", opening reads"});

  // the round comes down to b and c
  waited = 0;
  owed   = 0;
  while (waited < 20000) begin
    owed = 0;
    for (int b = 0; b < num_banks; b++) if (!rules.refreshed_in_round[0][b]) owed++;
    if (owed == 2 && !rules.refreshed_in_round[0][bank_b] && !rules.refreshed_in_round[0][bank_c])
      break;
    @(posedge vif.clk);
    waited++;
  end
  expect_true(
      owed == 2 && !rules.refreshed_in_round[0][bank_b] && !rules.refreshed_in_round[0][bank_c], {
      what, ": the round never came down to b and c"});

  // busy or open every other bank
  for (int b = 0; b < num_banks; b++)
    if (b != bank_b && b != bank_c) read_line(line_address(1'b0, b, 70, 0), 4);

  // the new round's first pick, then two more intervals of debt
  waited  = 0;
  repeats = 0;
  while (waited < 8 * interval_cycles() && repeats == 0) begin
    @(posedge vif.clk);
    waited++;
    repeats = refsb_repeats(0);
  end
  repeat (2 * interval_cycles()) @(posedge vif.clk);
  wait_idle(4000, what);
  running = 1'b0;

  foreach (refresh_banks[0][i])
    $display(
        "%s: REFSB %0d of PC0 to bank %0d in cycle %0d",
        what,
        i,
        refresh_banks[0][i],
        refresh_slots[0][i] / 2
    );

  // each whole round of REFSBs refreshes every bank once
  for (int pc = 0; pc < NUM_PC; pc++) begin
    int rounds;
    rounds = refresh_banks[pc].size() / num_banks;
    for (int r = 0; r < rounds; r++) begin
      bit seen[BANK_LIMIT];
      int missing;
      seen = '{default: 1'b0};
      for (int i = 0; i < num_banks; i++) seen[refresh_banks[pc][r*num_banks+i]] = 1'b1;
      missing = 0;
      for (int b = 0; b < num_banks; b++) if (!seen[b]) missing++;
      expect_true(missing == 0, $sformatf(
                  "%s: round %0d of PC%0d left %0d banks unrefreshed", what, r, pc, missing));
    end
  end

  $display(
      "%s: b %0d, c %0d, REFSBs on PC0 %0d, repeats across a round boundary PC0 %0d PC1 %0d, worst debt %0d (checker %0d), POSTPONE %0d",
      what, bank_b, bank_c, refresh_banks[0].size(), refsb_repeats(0), refsb_repeats(1),
      worst_debt[0], rules.max_debt_seen[0], refresh_postpone);
  expect_true(refsb_repeats(0) > 0, {
              what, ": no REFSB pattern b, c, b on PC0, so the case was not built"});
  for (int pc = 0; pc < NUM_PC; pc++)
    expect_true(rules.max_debt_seen[pc] <= refresh_postpone && worst_debt[pc] <= refresh_postpone,
                $sformatf(
                "%s: refresh debt of PC%0d reached %0d, POSTPONE %0d",
                what,
                pc,
                rules.max_debt_seen[pc],
                refresh_postpone
                ));
  check_device_image();
endtask
