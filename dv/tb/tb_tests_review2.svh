// review cases DR-27 to DR-30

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
              what, entry, first_cycle, age_cap));
endtask

// DR-27, read mode: a staged write W to row 5 of bank 2 and younger reads to row 9 of the closed
// bank. A light hit stream to bank 7 keeps reads waiting, so read mode holds. W itself may wait
// for the age cap, which the mode rules allow, so only the reads are checked for starvation.
task staged_write_in_read_mode();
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
  what = "staged write and younger reads to another row in read mode";
  default_settings();
  refresh_enable = 1'b0;
  age_cap = 1000;
  apply_reset(10);
  initialize();
  order.start(age_cap, 1'b0);
  order.watch_pc = 0;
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
      write_entry = longint'(cycle);
      write_request = request_of(write_burst);
      repeat (2) @(posedge vif.clk);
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
            aged_first_command(read_requests[k], longint'(read_bursts[k].t_request) + 2,
                               $sformatf("%s, read %0d", what, k), 1'b0, 6000);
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
    check_not_starved(read_requests[i], longint'(read_bursts[i].t_request) + 2,
                      $sformatf("%s, read %0d", what, i));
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
    for (int b = 0; b < num_banks; b++) if (!rules.refreshed_in_round[0][b]) begin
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
  q_request = request_of(q_burst);
  for (int i = 0; i < 12; i++) begin
    holders.push_back(make_burst(1'b1, 4, line_address(1'b0, other_bank, 5, i + 1), 0, 6,
                                 BURST_INCR));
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
  staged_write_in_read_mode();
  aged_write_without_register();
endtask
