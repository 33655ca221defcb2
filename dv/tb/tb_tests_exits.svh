// ACTs of reads in close succession, and refresh after a power-down or self-refresh exit

int act_group_row = 200;
int act_group_bank = 0;

// Single-atom reads to other banks of one PC on a quiet channel, with the AR handshakes spaced
// by gaps. Closed paging gives every read its own ACT, and the checker finds each late one.
task act_group(bit pc, int gaps[$], int lead, string what);
  tb_burst bursts[$];
  int count;
  int late_before;
  longint unsigned measured_before;
  count = gaps.size() + 1;
  wait_idle(4000, {what, ", previous group"});
  repeat (40 + lead) @(negedge vif.clk);
  late_before = rules.late_log.size();
  measured_before = rules.measured_acts;
  act_group_row++;

  // reads pushed at negedges reach their handshakes the same number of cycles apart
  for (int k = 0; k < count; k++) begin
    tb_burst burst;
    if (k > 0) repeat (gaps[k-1]) @(negedge vif.clk);
    burst = make_burst(1'b0, k, line_address(pc, act_group_bank, act_group_row, k) + 32 * (k % 2),
                       0, 5, BURST_INCR);
    act_group_bank = (act_group_bank + 3) % num_banks;
    bursts.push_back(burst);
    send_read(burst);
  end
  wait_idle(4000, what);

  for (int k = 1; k < count; k++)
    expect_true(bursts[k].t_request - bursts[k-1].t_request == gaps[k-1], $sformatf(
                "%s: AR handshakes %0d and %0d in cycles %0d and %0d, %0d apart instead of %0d",
                what,
                k - 1,
                k,
                bursts[k-1].t_request,
                bursts[k].t_request,
                bursts[k].t_request - bursts[k-1].t_request,
                gaps[k-1]
                ));
  expect_true(
      rules.measured_acts - measured_before == count, $sformatf(
      "%s: %0d of %0d ACTs matched their reads", what, rules.measured_acts - measured_before, count
      ));
  for (int i = late_before; i < rules.late_log.size(); i++) begin
    tb_late_act_t late;
    late = rules.late_log[i];
    fail_check($sformatf(
               "%s: cycle %0d, ACT PC%0d bank %0d row %0d in slot %0d, expected in slot %0d, the earliest slot the rules allowed from slot %0d, 4 cycles after its AR handshake",
               what,
               late.slot / 2,
               late.pc,
               late.bank,
               late.row,
               late.slot,
               late.legal_slot,
               late.from_slot
               ));
  end
  $display("%s: AR handshakes from cycle %0d, %0d ACTs, %0d late", what, bursts[0].t_request,
           rules.measured_acts - measured_before, rules.late_log.size() - late_before);
endtask

task test_act_back_to_back();
  int patterns[$][$];
  default_settings();
  refresh_enable = 1'b0;
  page_policy = PAGE_CLOSED;
  apply_reset(10);
  initialize();
  rules.measure_acts = 1'b1;
  patterns = '{'{1}, '{2}, '{3}, '{1, 1}, '{1, 1, 1}, '{1, 2}, '{2, 1}};
  for (int lead = 0; lead < 4; lead++)
    for (int pc = 0; pc < NUM_PC; pc++)
      foreach (patterns[p]) begin
        string gaps;
        gaps = "";
        foreach (patterns[p][k])
        gaps = {gaps, (k == 0) ? "" : " ", $sformatf("%0d", patterns[p][k])};
        act_group(1'(pc), patterns[p], lead, $sformatf(
                  "PC%0d, %0d reads, AR gaps %s, lead %0d", pc, patterns[p].size() + 1, gaps, lead
                  ));
      end
  rules.measure_acts = 1'b0;
endtask

// Refresh after an exit. The checker keeps the debt from the REFs and REFSBs on the PHY and
// fails any debt past POSTPONE or pulled in past PULL_IN. Here every urgent refresh must follow
// within U, and STATUS must show a debt within the limits that agrees with the checker.
int exit_debt_worst[NUM_PC];
int exit_status_worst[NUM_PC];
int exit_urgent_worst[NUM_PC];
string exit_case;
int exit_pde_count;
int exit_pdx_count;
int exit_srx_count;

// the checker's debt rise can lead the controller's by one cycle
localparam int ExitRiseSlack = 2;

function void exit_rules_kept(string what);
  expect_true(urgency_bound() < shortest_interval(), $sformatf(
              "%s: U %0d slots is not below the shortest interval %0d",
              what,
              urgency_bound(),
              shortest_interval()
              ));
  expect_true(timing.trfcsb + 2 <= (num_banks - 1) * shortest_interval(), $sformatf(
              "%s: tRFCSB %0d above the limit for the shortest interval %0d",
              what,
              timing.trfcsb,
              shortest_interval()
              ));
endfunction

task watch_exit_refresh(ref bit running);
  longint since[NUM_PC];
  bit reported[NUM_PC];
  since = '{default: -1};
  reported = '{default: 1'b0};
  exit_debt_worst = '{default: 0};
  exit_urgent_worst = '{default: 0};
  while (running) begin
    @(negedge vif.clk);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      thb_row_cmd_e command;
      command = vif.phy_req.row[s].cmd;
      if (command == ROW_PDE) exit_pde_count++;
      if (command == ROW_PDX) exit_pdx_count++;
      if (command == ROW_SRX) exit_srx_count++;
    end

    // urgency runs from the debt rise to POSTPONE until the refresh that lowers it
    for (int pc = 0; pc < NUM_PC; pc++) begin
      longint paid;
      longint now;
      now  = 2 * (longint'(cycle) - 1);
      paid = refresh_per_bank ? rules.pc_last_refsb[pc] : rules.last_ref[pc];
      if (rules.debt[pc] > exit_debt_worst[pc]) exit_debt_worst[pc] = rules.debt[pc];
      if (since[pc] >= 0 && rules.debt[pc] < refresh_postpone) begin
        if (paid - since[pc] > exit_urgent_worst[pc]) exit_urgent_worst[pc] = paid - since[pc];
        if (!reported[pc])
          expect_true(paid - since[pc] <= urgency_bound() + ExitRiseSlack, $sformatf(
                      "%s: cycle %0d, urgent refresh of PC%0d in slot %0d, %0d slots after the debt reached %0d in slot %0d, bound U %0d",
                      exit_case,
                      paid / 2,
                      pc,
                      paid,
                      paid - since[pc],
                      refresh_postpone,
                      since[pc],
                      urgency_bound()
                      ));
        since[pc] = -1;
      end
      if (since[pc] < 0 && rules.debt[pc] >= refresh_postpone) begin
        since[pc] = now;
        reported[pc] = 1'b0;
      end
      if (since[pc] >= 0 && !reported[pc] && now - since[pc] > urgency_bound() + ExitRiseSlack)
      begin
        fail_check($sformatf(
                   "%s: cycle %0d, PC%0d urgent since slot %0d (cycle %0d) with debt %0d, expected its refresh by slot %0d (U %0d), none seen",
                   exit_case,
                   now / 2,
                   pc,
                   since[pc],
                   since[pc] / 2,
                   rules.debt[pc],
                   since[pc] + urgency_bound() + ExitRiseSlack,
                   urgency_bound()
                   ));
        reported[pc] = 1'b1;
      end
    end
  end
endtask

// read STATUS back to back for a number of cycles, or until the power state is reached, and
// report the first reading of each PC outside the limits or away from the checker
task poll_exit_status(int cycles, int power, string what);
  longint unsigned stop_cycle;
  bit [31:0] status;
  bit outside[NUM_PC];
  bit apart[NUM_PC];
  outside = '{default: 1'b0};
  apart = '{default: 1'b0};
  stop_cycle = cycle + cycles;
  while (cycle < stop_cycle) begin
    reg_read(REG_STATUS, status);
    for (int pc = 0; pc < NUM_PC; pc++) begin
      int reported;
      reported = (pc == 0) ? int'($signed(status[12:8])) : int'($signed(status[20:16]));
      if (reported > exit_status_worst[pc]) exit_status_worst[pc] = reported;
      if (!outside[pc]) begin
        outside[pc] = reported < -refresh_pull_in || reported > refresh_postpone;
        expect_true(!outside[pc], $sformatf(
                    "%s: cycle %0d, STATUS.DEBT%0d reads %0d, expected %0d to %0d",
                    what,
                    cycle,
                    pc,
                    reported,
                    -refresh_pull_in,
                    refresh_postpone
                    ));
      end
      if (!apart[pc]) begin
        apart[pc] = reported < rules.debt[pc] - 1 || reported > rules.debt[pc] + 1;
        expect_true(!apart[pc], $sformatf(
                    "%s: cycle %0d, STATUS.DEBT%0d reads %0d, expected %0d give or take 1 by the interval rule",
                    what,
                    cycle,
                    pc,
                    reported,
                    rules.debt[pc]
                    ));
      end
    end
    if (power >= 0 && int'(status[5:4]) == power) break;
  end
endtask

function void exit_debt_summary(string what);
  $display(
      "%s: checker debt PC0 up to %0d, PC1 up to %0d, STATUS up to %0d and %0d, longest urgency %0d and %0d slots, U %0d, POSTPONE %0d",
      what, exit_debt_worst[0], exit_debt_worst[1], exit_status_worst[0], exit_status_worst[1],
      exit_urgent_worst[0], exit_urgent_worst[1], urgency_bound(), refresh_postpone);
  for (int pc = 0; pc < NUM_PC; pc++)
  expect_true(exit_debt_worst[pc] <= refresh_postpone, $sformatf(
              "%s: checker's debt of PC%0d reached %0d, POSTPONE %0d",
              what,
              pc,
              exit_debt_worst[pc],
              refresh_postpone
              ));
endfunction

task exit_refresh_settings(int trefi);
  default_settings();
  refresh_per_bank = 1'b1;
  refresh_postpone = 1;
  refresh_pull_in = 0;
  timing.trefi = trefi;
endtask

// SR_REQ set on an idle channel and cleared after a hold, with tXS above one interval
task self_refresh_exit_case(int txs);
  int holds[$];
  int offsets[$];
  int refreshes[NUM_PC];
  bit running;
  string what;
  exit_refresh_settings(4565);
  timing.trfc = 319;
  timing.trfcsb = 71;
  timing.txs = txs;
  what = $sformatf("self-refresh, tXS %0d, interval %0d", txs, rules.interval_slots(temp_level));
  exit_rules_kept(what);
  exit_case = what;
  apply_reset(10);
  initialize();
  running = 1'b1;
  exit_status_worst = '{default: 0};
  exit_pde_count = 0;
  exit_pdx_count = 0;
  exit_srx_count = 0;
  fork
    watch_exit_refresh(running);
  join_none

  holds   = '{20, 150, 400};
  offsets = '{0, 50, 110};
  foreach (holds[i]) begin
    longint srx_slot;
    poll_exit_status(offsets[i], -1, what);
    sr_request = 1'b1;
    reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
    poll_exit_status(4000, PWR_SELF_REF, {what, ", entry"});
    expect_true(rules.power == PWR_SELF_REF, $sformatf("%s: no self-refresh entry", what));
    poll_exit_status(holds[i], -1, {what, ", in self-refresh"});
    sr_request = 1'b0;
    reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
    poll_exit_status(4000, PWR_ACTIVE, {what, ", exit"});
    srx_slot  = rules.last_srx;
    refreshes = rules.refresh_commands;

    // tXS and then three intervals
    poll_exit_status(
        (txs + 1) / 2 + 3 * interval_cycles(), -1, $sformatf(
        "%s, SRX in cycle %0d after %0d cycles in self-refresh", what, srx_slot / 2, holds[i]));
    for (int pc = 0; pc < NUM_PC; pc++)
    expect_true(rules.refresh_commands[pc] - refreshes[pc] >= 2, $sformatf(
                "%s: %0d REFSBs of PC%0d in three intervals after the SRX in cycle %0d",
                what,
                rules.refresh_commands[pc] - refreshes[pc],
                pc,
                srx_slot / 2
                ));
  end
  running = 1'b0;
  repeat (2) @(negedge vif.clk);
  expect_true(exit_srx_count == holds.size(), $sformatf(
              "%s: %0d SRX commands, expected %0d", what, exit_srx_count, holds.size()));
  exit_debt_summary(what);
endtask

// automatic power-down on an idle channel
task power_down_exit_case(int txp, int idle, ref int entries);
  bit running;
  string what;
  exit_refresh_settings(2272);
  timing.txp = txp;
  pd_enable = 1'b1;
  pd_idle = idle;
  what = $sformatf("power-down, tXP %0d, PD_IDLE %0d, interval %0d", txp, idle,
                   rules.interval_slots(temp_level));
  exit_rules_kept(what);
  exit_case = what;
  apply_reset(10);
  initialize();
  running = 1'b1;
  exit_status_worst = '{default: 0};
  exit_pde_count = 0;
  exit_pdx_count = 0;
  exit_srx_count = 0;
  fork
    watch_exit_refresh(running);
  join_none
  poll_exit_status(8 * interval_cycles(), -1, what);
  running = 1'b0;
  repeat (2) @(negedge vif.clk);
  $display("%s: %0d PDE and %0d PDX", what, exit_pde_count, exit_pdx_count);
  entries += exit_pde_count;
  exit_debt_summary(what);

  // a read out of whatever state the channel is in
  read_line(line_address(1'b1, 4, 30, 2), 1);
  wait_idle(4000, {what, ", read"});
endtask

task test_refresh_exit_debt_self_refresh();
  int exit_times[$];
  exit_times = '{600, 450};
  foreach (exit_times[i]) self_refresh_exit_case(exit_times[i]);
endtask

// tXP above the interval, above U and at the reference value, with the entry at several phases
task test_refresh_exit_debt_power_down();
  int exit_times[$];
  int idle_times[$];
  int entries;
  exit_times = '{255, 100, 7};
  idle_times = '{4, 27, 50};
  entries = 0;
  foreach (exit_times[i])
    foreach (idle_times[k]) power_down_exit_case(exit_times[i], idle_times[k], entries);
  expect_true(entries > 0, "no power-down entry in any case");
endtask
