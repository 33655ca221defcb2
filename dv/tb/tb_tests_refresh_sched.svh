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

// DR-31: per-bank mode with the largest tRFCSB that the register rules allow. Banks b and c are
// opened first, so that the closed banks take the round and b and c are owed last, as open free
// banks. Every other bank then gets a read and stays open, so that at the first pick of the next
// round b is the only closed free bank while still inside its tRFCSB, and the REFSB must go to an
// open bank instead. The interval is shortened where that lets the tRFCSB rule, not the width of
// the field, set the limit.
typedef struct {
  longint slot;
  int bank;
  bit round_start;
  bit case_built;
} refsb_record_t;

refsb_record_t refsb_log[NUM_PC][$];
int lowest_debt[NUM_PC];

// U of the per-bank mode, in slots
function int urgency_bound();
  int write_close;
  write_close = timing.tccd + ((timing.trtp > timing.wl + 2 + timing.twr) ?
      timing.trtp : timing.wl + 2 + timing.twr);
  return ((timing.tras > write_close) ? timing.tras : write_close) + timing.trp + timing.trrefd +
      timing.tccd + 17;
endfunction

function longint shortest_interval();
  longint shortest;
  shortest = -1;
  for (int code = 0; code < NUM_TEMP_CODES; code++)
  if (shortest < 0 || rules.interval_slots(TEMP_WIDTH'(code)) < shortest)
    shortest = rules.interval_slots(TEMP_WIDTH'(code));
  return shortest;
endfunction

function bit bank_busy(int pc, int bank);
  foreach (order.reads[pc][i]) if (order.reads[pc][i].location.bank == bank) return 1'b1;
  foreach (order.writes[pc][i]) if (order.writes[pc][i].location.bank == bank) return 1'b1;
  return 1'b0;
endfunction

// REFSBs as they reach the PHY, with the bank state that the first pick of a round saw
task watch_refsb(ref bit running);
  longint open_cycle[NUM_PC][BANK_LIMIT];
  int held[NUM_PC];
  open_cycle = '{default: -1};
  held = '{default: 0};
  lowest_debt = '{default: 0};
  for (int pc = 0; pc < NUM_PC; pc++) refsb_log[pc].delete();
  while (running) begin
    @(negedge vif.clk);

    // a debt below the limit for one cycle is an increment that the checker makes a cycle late
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (rules.debt[pc] < -refresh_pull_in) held[pc]++;
      else held[pc] = 0;
      if (held[pc] > 1 && rules.debt[pc] < lowest_debt[pc]) lowest_debt[pc] = rules.debt[pc];
    end

    for (int s = 0; s < NUM_SLOTS; s++) begin
      thb_row_slot_t command;
      refsb_record_t record;
      int pc;
      command = vif.phy_req.row[s];
      if (command.cmd != ROW_REFSB) continue;
      pc = int'(command.pc);
      record.slot = 2 * longint'(cycle) + s;
      record.bank = int'(command.bank);
      record.round_start = 1'b1;
      for (int b = 0; b < num_banks; b++)
      if (rules.refreshed_in_round[pc][b]) record.round_start = 1'b0;
      record.case_built = 1'b0;

      // the round ended b, c and the REFSB went elsewhere while b was closed, free and inside
      // its tRFCSB, with every other bank open or busy
      if (record.round_start && refsb_log[pc].size() >= 2) begin
        int bank_b;
        int bank_c;
        bit others;
        bank_b = refsb_log[pc][$-1].bank;
        bank_c = refsb_log[pc][$].bank;
        others = 1'b1;
        for (int b = 0; b < num_banks; b++)
        if (b != bank_b && b != bank_c && b != record.bank && !rules.open[pc][b] && !bank_busy(
                pc, b
            ))
          others = 1'b0;
        record.case_built = bank_b != bank_c && record.bank != bank_b &&
            record.slot < refsb_log[pc][$-1].slot + timing.trfcsb && !rules.open[pc][bank_b] &&
            !bank_busy(pc, bank_b) && others &&
            open_cycle[pc][record.bank] > refsb_log[pc][$].slot / 2;
        $display(
            "first REFSB of a round on PC%0d: bank %0d in cycle %0d, round ended %0d, %0d, bank %0d %0d slots after its REFSB (tRFCSB %0d), other banks open or busy %0d, case built %0d",
            pc, record.bank, record.slot / 2, bank_b, bank_c, bank_b,
            record.slot - refsb_log[pc][$-1].slot, timing.trfcsb, others, record.case_built);
      end
      refsb_log[pc].push_back(record);
    end

    for (int pc = 0; pc < NUM_PC; pc++)
    for (int b = 0; b < num_banks; b++) if (rules.open[pc][b]) open_cycle[pc][b] = longint'(cycle);
  end
endtask

task test_dr31_refsb_round();
  int field_limit;
  int rule_limit;
  int interval;
  int bank_b;
  int bank_c;
  int owed;
  int waited;
  int cases;
  bit running;
  string what;
  default_settings();
  refresh_per_bank = 1'b1;
  refresh_postpone = 1;
  refresh_pull_in = 0;

  // tRFCSB + 2 <= (NUM_BANKS - 1) x the shortest interval, with U below that interval
  field_limit = (1 << LONG_TIMING_WIDTH) - 1;
  interval = (field_limit + 2) / (num_banks - 1);
  if (interval > urgency_bound()) timing.trefi = interval << $clog2(num_banks);
  rule_limit = (num_banks - 1) * int'(shortest_interval()) - 2;
  timing.trfcsb = (rule_limit < field_limit) ? rule_limit : field_limit;
  what = $sformatf("per-bank round ending b, c with tRFCSB %0d", timing.trfcsb);
  $display(
      "%s: %0d banks, tREFI %0d, shortest interval %0d, U %0d, tRFCSB limit %0d by the register rule and %0d by the field",
      what, num_banks, timing.trefi, shortest_interval(), urgency_bound(), rule_limit, field_limit);
  expect_true(urgency_bound() < shortest_interval(), {what, ": U is not below the interval"});

  apply_reset(10);
  initialize();
  order.start(age_cap, 1'b0);
  start_response_watch();
  running = 1'b1;
  worst_debt = '{default: 0};
  fork
    track_debt(running);
    watch_refsb(running);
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

  // open every other bank
  for (int b = 0; b < num_banks; b++)
    if (b != bank_b && b != bank_c) read_line(line_address(1'b0, b, 70, 0), 4);

  // three more rounds, so that b is refreshed again
  repeat (3 * num_banks * interval_cycles()) @(posedge vif.clk);
  wait_idle(4000, what);
  running = 1'b0;
  @(negedge vif.clk);

  foreach (refsb_log[0][i])
    $display(
        "%s: REFSB %0d of PC0 to bank %0d in cycle %0d",
        what,
        i,
        refsb_log[0][i].bank,
        refsb_log[0][i].slot / 2
    );

  // no REFSB inside tRFCSB of the previous one to its bank
  for (int pc = 0; pc < NUM_PC; pc++)
    foreach (refsb_log[pc][i])
      for (int k = i - 1; k >= 0; k--)
        if (refsb_log[pc][k].bank == refsb_log[pc][i].bank) begin
          expect_true(refsb_log[pc][i].slot - refsb_log[pc][k].slot >= timing.trfcsb, $sformatf(
                      "%s: REFSB to bank %0d of PC%0d in slot %0d, %0d slots after the previous one, tRFCSB %0d",
                      what,
                      refsb_log[pc][i].bank,
                      pc,
                      refsb_log[pc][i].slot,
                      refsb_log[pc][i].slot - refsb_log[pc][k].slot,
                      timing.trfcsb
                      ));
          break;
        end

  // each whole round refreshes every bank once
  for (int pc = 0; pc < NUM_PC; pc++) begin
    int first;
    int rounds;
    first  = -1;
    rounds = 0;
    foreach (refsb_log[pc][i]) if (refsb_log[pc][i].round_start && first < 0) first = i;
    expect_true(first == 0, $sformatf("%s: PC%0d logged REFSBs before its first round", what, pc));
    for (
        int start = first;
        start >= 0 && start + num_banks <= refsb_log[pc].size();
        start += num_banks
    ) begin
      bit seen[BANK_LIMIT];
      int missing;
      seen = '{default: 1'b0};
      for (int i = 0; i < num_banks; i++) seen[refsb_log[pc][start+i].bank] = 1'b1;
      missing = 0;
      for (int b = 0; b < num_banks; b++) if (!seen[b]) missing++;
      expect_true(missing == 0 && refsb_log[pc][start].round_start, $sformatf(
                  "%s: round %0d of PC%0d left %0d banks unrefreshed", what, rounds, pc, missing));
      rounds++;
    end
    expect_true(rounds >= 3, $sformatf("%s: only %0d whole rounds on PC%0d", what, rounds, pc));
  end

  // the case was built
  cases = 0;
  foreach (refsb_log[0][i]) if (refsb_log[0][i].case_built) cases++;
  $display(
      "%s: b %0d, c %0d, REFSBs on PC0 %0d, first picks with b closed, free and inside tRFCSB %0d, debt PC0 %0d to %0d (checker %0d), PC1 %0d to %0d, POSTPONE %0d, PULL_IN %0d",
      what, bank_b, bank_c, refsb_log[0].size(), cases, lowest_debt[0], worst_debt[0],
      rules.max_debt_seen[0], lowest_debt[1], worst_debt[1], refresh_postpone, refresh_pull_in);
  expect_true(cases > 0, {
              what,
              ": no round started while its second last bank was closed, free and inside tRFCSB with every other bank open or busy, so the case was not built"
              });
  for (int pc = 0; pc < NUM_PC; pc++)
    expect_true(
        rules.max_debt_seen[pc] <= refresh_postpone && worst_debt[pc] <= refresh_postpone &&
                lowest_debt[pc] >= -refresh_pull_in,
        $sformatf(
        "%s: refresh debt of PC%0d from %0d to %0d, POSTPONE %0d, PULL_IN %0d",
        what,
        pc,
        lowest_debt[pc],
        rules.max_debt_seen[pc],
        refresh_postpone,
        refresh_pull_in
        ));
  check_device_image();
endtask
