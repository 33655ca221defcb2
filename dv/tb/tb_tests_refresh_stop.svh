// refresh stop, the shutdown close and self-refresh entry with a short per-bank interval

typedef struct {
  longint slot;
  thb_row_cmd_e row;
  int pc;
  string text;
} logged_command_t;

logged_command_t command_log[$];
longint rise_log[$];
longint rise_total_seen = 0;
bit command_log_running = 1'b0;

// every command on phy_req by slot, and the debt rises of PC0 as the checker counts them
task log_commands();
  forever begin
    longint total;
    @(negedge vif.clk);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      thb_row_slot_t row_command;
      thb_col_slot_t col_command;
      row_command = vif.phy_req.row[s];
      col_command = vif.phy_req.col[s];
      if (row_command.cmd != ROW_NOP)
        command_log.push_back('{2 * longint'(cycle) + s, row_command.cmd, int'(row_command.pc),
                              rules.row_text(row_command)});
      if (col_command.cmd != COL_NOP)
        command_log.push_back('{2 * longint'(cycle) + s, ROW_NOP, int'(col_command.pc),
                              rules.col_text(col_command)});
    end

    // the checker counts a rise at the clock edge that ends its cycle
    total = rules.debt[0] + rules.refresh_commands[0];
    if (total > rise_total_seen) rise_log.push_back(longint'(cycle) - 1);
    rise_total_seen = total;
  end
endtask

function void start_command_log();
  command_log.delete();
  rise_log.delete();
  if (command_log_running) return;
  command_log_running = 1'b1;
  fork
    log_commands();
  join_none
endfunction

// first logged row command of a kind from a slot on, as an index into the log, or -1
function int find_row_command(thb_row_cmd_e kind, longint from_slot, int pc = -1);
  foreach (command_log[i]) begin
    if (command_log[i].row == kind && command_log[i].slot >= from_slot &&
        (pc < 0 || command_log[i].pc == pc))
      return i;
  end
  return -1;
endfunction

function int count_row_commands_from(thb_row_cmd_e kind, longint from_slot);
  int count;
  count = 0;
  foreach (command_log[i])
  if (command_log[i].row == kind && command_log[i].slot >= from_slot) count++;
  return count;
endfunction

// the logged debt rise nearest to a cycle, or -1
function longint nearest_rise(longint at);
  longint nearest;
  nearest = -1;
  foreach (rise_log[i]) begin
    if (nearest < 0 || (rise_log[i] > at ? rise_log[i] - at : at - rise_log[i]) <
        (nearest > at ? nearest - at : at - nearest))
      nearest = rise_log[i];
  end
  return nearest;
endfunction

// REF_EN cleared

int stop_points;
int stop_pending;
int stop_at_edge;

// One point: reset, init, and a CTRL write that clears REF_EN delay cycles after init. From
// reset the debt is zero and PULL_IN is 15, so pull-ins follow one another for many tRFC and a
// refresh is almost always waiting when the write lands.
task ref_stop_point(bit per_bank, int refresh_time, int delay);
  bit [31:0] value;
  longint write_cycle;
  longint stop_slot;
  longint unsigned address;
  int lead;
  int late;
  bit pending;
  string what;
  what = $sformatf(
      "%s, %s %0d, REF_EN cleared %0d cycles after init",
      per_bank ? "per-bank" : "all-bank",
      per_bank ? "tRFCSB" : "tRFC",
      refresh_time,
      delay
  );
  default_settings();
  refresh_per_bank = per_bank;
  refresh_postpone = 2;
  refresh_pull_in = 15;
  timing.trefi = per_bank ? 2400 : 400;
  if (per_bank) timing.trfcsb = refresh_time;
  else timing.trfc = refresh_time;
  apply_reset(10);
  initialize();
  start_command_log();

  // a lone request now and then, shortly before the write
  lead = (delay % 4 == 1 && delay >= 13) ? 2 + (delay / 4) % 12 : 0;
  repeat (delay - lead) @(posedge vif.clk);
  if (lead > 0) begin
    address = line_address(1'(delay / 4), (delay / 4) % num_banks, 20 + delay, delay % 16);
    if ((delay / 4) % 3 == 1) write_line(address, 3);
    else read_line(address, 3);
    repeat (lead) @(posedge vif.clk);
  end

  value = ctrl_value(1'b1, 1'b0);
  value[CTRL_REF_EN] = 1'b0;
  reg_write(REG_CTRL, value);
  write_cycle = longint'(cycle);
  stop_slot = 2 * (write_cycle + 2);
  rules.refresh_stop_slot = stop_slot;

  // the checker has counted the write cycle, and holds its debts from the next one
  @(negedge vif.clk);
  refresh_enable = 1'b0;
  pending = rules.debt[0] > -refresh_pull_in || rules.debt[1] > -refresh_pull_in;
  repeat ((refresh_time + 1) / 2 + 16) @(posedge vif.clk);

  late = -1;
  foreach (command_log[i]) begin
    if (!(command_log[i].row inside {ROW_REF, ROW_REFSB})) continue;
    if (command_log[i].slot >= stop_slot) begin
      if (late < 0) late = i;
    end else if (command_log[i].slot >= 2 * write_cycle) stop_at_edge++;
  end
  stop_points++;
  if (pending) stop_pending++;
  expect_true(late < 0, $sformatf(
              "%s: %s on phy_req in cycle %0d, expected no REF or REFSB from cycle %0d (CTRL write completed in cycle %0d)",
              what,
              late < 0 ? "" : command_log[late].text,
              late < 0 ? -1 : command_log[late].slot / 2,
              write_cycle + 2,
              write_cycle
              ));
  wait_idle(4000, what);
  rules.refresh_stop_slot = -1;
endtask

task test_ref_stop_candidate();
  int refresh_times[5] = '{30, 50, 70, 30, 70};
  stop_points  = 0;
  stop_pending = 0;
  stop_at_edge = 0;
  foreach (refresh_times[k])
    for (int delay = 0; delay < 40; delay++) ref_stop_point(k >= 3, refresh_times[k], delay);
  $display(
      "REF_EN cleared at %0d points, %0d with a refresh allowed, %0d refreshes in the write cycle or the next",
      stop_points, stop_pending, stop_at_edge);
  expect_true(4 * stop_pending >= 3 * stop_points, $sformatf(
              "a refresh was allowed at only %0d of %0d points", stop_pending, stop_points));
endtask

// per-bank refresh whose interval is 103 slots in every build: rate 4 on 8 banks, 2 on 16 and
// 1 on 32
task short_interval_settings();
  default_settings();
  refresh_per_bank = 1'b1;
  refresh_postpone = 8;
  refresh_pull_in  = 0;
  for (int code = 0; code < NUM_TEMP_CODES; code++)
    temp_rate[code] = thb_rate_e'(int'(RATE_NORMAL) + 5 - bank_bits());
endtask

// shutdown

// One point: CATTRIP rises offset cycles from a debt rise on an idle channel. Once the close
// has sent its PREA to both pseudo-channels, no command of any kind may follow.
task shutdown_point(int offset);
  bit [31:0] status;
  longint rise;
  longint nearest;
  longint target;
  longint close_slot;
  int close_index[NUM_PC];
  int late;
  int polls;
  int waited;
  string what;
  short_interval_settings();
  apply_reset(10);
  initialize();
  start_command_log();

  // CATTRIP offset cycles from the rise after the first one seen
  waited = 0;
  while (rise_log.size() == 0 && waited < 4 * interval_cycles()) begin
    @(negedge vif.clk);
    waited++;
  end
  expect_true(rise_log.size() != 0, "no debt rise after init");
  rise   = (rise_log.size() != 0) ? rise_log[0] : longint'(cycle);
  target = rise + interval_cycles() + offset;
  while (longint'(cycle) < target - 1) @(negedge vif.clk);
  cattrip_level = 1'b1;
  while (cattrip_first_cycle < 0) @(negedge vif.clk);
  expect_true(cattrip_first_cycle == target, $sformatf(
              "CATTRIP high from cycle %0d, planned %0d", cattrip_first_cycle, target));

  status = '0;
  polls  = 0;
  while (!status[STATUS_SHUT_DONE] && polls < 1000) begin
    reg_read(REG_STATUS, status);
    polls++;
  end
  rules.stopped = 1'b1;
  repeat (3 * interval_cycles()) @(posedge vif.clk);

  nearest = nearest_rise(cattrip_first_cycle);
  what = $sformatf("CATTRIP in cycle %0d, debt rise in cycle %0d", cattrip_first_cycle, nearest);
  expect_true(status[STATUS_SHUTDOWN] && status[STATUS_SHUT_DONE], $sformatf(
              "%s: STATUS %h, expected SHUTDOWN and SHUT_DONE", what, status));

  close_slot = -1;
  for (int pc = 0; pc < NUM_PC; pc++) begin
    close_index[pc] = find_row_command(ROW_PREA, 2 * cattrip_first_cycle, pc);
    expect_true(close_index[pc] >= 0, $sformatf("%s: no PREA to PC%0d after CATTRIP", what, pc));
    if (close_index[pc] >= 0 && command_log[close_index[pc]].slot > close_slot)
      close_slot = command_log[close_index[pc]].slot;
  end
  late = -1;
  foreach (command_log[i])
    if (late < 0 && close_slot >= 0 && command_log[i].slot > close_slot) late = i;
  expect_true(late < 0, $sformatf(
              "%s: %s on phy_req in cycle %0d, expected no command after the last PREA of the close in cycle %0d",
              what,
              late < 0 ? "" : command_log[late].text,
              late < 0 ? -1 : command_log[late].slot / 2,
              close_slot / 2
              ));
  $display("%s: close PREAs in cycles %0d and %0d, %0d commands after them", what,
           close_index[0] < 0 ? -1 : command_log[close_index[0]].slot / 2,
           close_index[1] < 0 ? -1 : command_log[close_index[1]].slot / 2,
           late < 0 ? 0 : command_log.size() - late);
endtask

task test_shutdown_close_last();
  for (int offset = -26; offset < 26; offset++) shutdown_point(offset);
endtask

// self-refresh entry

// The close, the flush of up to POSTPONE REFSBs per pseudo-channel and one tRFCSB wait, in
// cycles. U holds the close, one REFSB and the controller's own delay. The margin allows for the
// CTRL write reaching the entry and the SRE's own issue.
function int sre_entry_bound();
  localparam int Margin = 16;
  int slots;
  slots = refresh_close_bound(1'b1) + (refresh_postpone - 1) * timing.trrefd + timing.trfcsb;
  return (slots + 1) / 2 + Margin;
endfunction

// SR_REQ, or SR_EN with a short SR_IDLE, on an idle channel at four phases of the debt rises
task sre_short_interval_run(bit by_request);
  longint unsigned address;
  longint write_cycle;
  longint sre_cycle;
  longint interval;
  bit [31:0] status;
  int bound;
  int urgency;
  int sre_index;
  string what;
  short_interval_settings();
  sr_idle = 16;
  apply_reset(10);
  initialize();
  start_command_log();

  // the case, within the register rules of the refresh section
  interval = rules.interval_slots(0);
  urgency  = refresh_close_bound(1'b1);
  expect_true(interval < timing.trfcsb, $sformatf(
              "per-bank interval %0d slots, not below tRFCSB %0d", interval, timing.trfcsb));
  expect_true(urgency < interval && timing.trfcsb + 2 <= (num_banks - 1) * interval, $sformatf(
              "interval %0d slots outside the register rules (U %0d, tRFCSB %0d)",
              interval,
              urgency,
              timing.trfcsb
              ));
  bound = sre_entry_bound();
  if (!by_request) bound += sr_idle + interval_cycles();

  // a little traffic, then an idle channel
  address = line_address(1'b0, 0, 60, 0);
  for (int i = 0; i < 8; i++) write_line(line_address(1'(i % 2), 2 * i % num_banks, 60, i), i);
  wait_idle(4000, "writes before the entry");
  for (int i = 0; i < 8; i++) read_line(line_address(1'(i % 2), 2 * i % num_banks, 60, i), i);
  wait_idle(4000, "reads before the entry");
  repeat (3 * interval_cycles()) @(posedge vif.clk);

  for (int point = 0; point < 4; point++) begin
    int refreshes;
    string seen;
    what = $sformatf(
        "%s, %0d banks, interval %0d slots, entry %0d",
        by_request ? "SR_REQ" : "SR_EN",
        num_banks,
        interval,
        point
    );
    repeat (cycles_to_rise(0) + 13 * point) @(posedge vif.clk);
    if (by_request) sr_request = 1'b1;
    else sr_enable = 1'b1;
    reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
    write_cycle = longint'(cycle);

    // past the bound, watch on for a while to tell a late SRE from none
    while (rules.power != PWR_SELF_REF && longint'(cycle) <= write_cycle + 3000) @(negedge vif.clk);
    sre_index = find_row_command(ROW_SRE, 2 * write_cycle);
    sre_cycle = (sre_index < 0) ? -1 : command_log[sre_index].slot / 2;
    refreshes = count_row_commands_from(ROW_REFSB, 2 * write_cycle);
    if (sre_cycle < 0) seen = $sformatf("no SRE by cycle %0d", cycle);
    else seen = $sformatf("SRE in cycle %0d", sre_cycle);
    expect_true(sre_cycle >= 0 && sre_cycle <= write_cycle + bound, $sformatf(
                "%s: %s, expected the SRE by cycle %0d (CTRL write completed in cycle %0d, bound %0d cycles), %0d REFSBs since the write",
                what,
                seen,
                write_cycle + bound,
                write_cycle,
                bound,
                refreshes
                ));
    $display("%s: SRE %0d cycles after the CTRL write, bound %0d, %0d REFSBs in between", what,
             sre_cycle < 0 ? -1 : sre_cycle - write_cycle, bound, refreshes);
    if (sre_cycle >= 0) begin
      reg_read(REG_STATUS, status);
      expect_true(status[5:4] == 2'd2, $sformatf(
                  "%s: STATUS.POWER %0d after the SRE, expected 2 (self-refresh)", what, status[5:4]
                  ));
    end

    // back to active, with time to settle after tXS
    sr_request = 1'b0;
    sr_enable  = 1'b0;
    reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
    if (!by_request && sre_cycle >= 0) begin
      read_line(address, 5);
      wait_idle(4000, {what, ": read out of self-refresh"});
    end
    wait_power(PWR_ACTIVE, 4000, {what, ": exit"});
    repeat (timing.txs / 2 + 2 * interval_cycles()) @(posedge vif.clk);
  end
  check_device_image();
endtask

task test_sre_short_interval();
  sre_short_interval_run(1'b1);
  sre_short_interval_run(1'b0);
endtask
