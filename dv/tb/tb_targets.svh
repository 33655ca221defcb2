// performance targets, each reported as TARGET lines

task report_target(string name, real measured, real target, bit higher_is_better, string unit = "");
  bit pass;
  pass = higher_is_better ? (measured >= target) : (measured <= target);
  $display("TARGET %s: measured %0.3f%s, target %0.3f%s, %s", name, measured, unit, target, unit,
           pass ? "PASS" : "MISS");
  expect_true(pass, $sformatf("target %s missed", name));
endtask

// keep the read queue fed until the window closes
task stream_reads(longint unsigned base, int cycles, int warmup, output real utilization);
  longint unsigned address;
  longint unsigned start_slots;
  longint unsigned start_cycle;
  int fed;
  address = base;
  fed = 0;
  start_cycle = 0;
  start_slots = 0;
  while (1) begin
    while (ar_queue.size() < 4) begin
      send_read(make_burst(1'b0, fed % id_count, address, 15, 6, BURST_INCR));
      address += 1024;
      fed++;
    end
    @(posedge vif.clk);
    if (start_cycle == 0 && data_slots != 0) start_cycle = cycle + warmup;
    if (start_cycle != 0 && cycle == start_cycle) start_slots = data_slots;
    if (start_cycle != 0 && cycle >= start_cycle + cycles) break;
  end
  utilization = real'(data_slots - start_slots) / real'(2 * NUM_PC * cycles);
  wait_idle(40000, "streaming reads");
endtask

task test_target_streaming();
  real utilization;
  int  window;
  window = (4 * reference_timing().trefi + 1) / 2 + 200;

  // per-bank refresh at the normal rate is the target
  default_settings();
  refresh_per_bank = 1'b1;
  apply_reset(10);
  initialize();
  order.start(age_cap);
  stream_reads(line_address(1'b0, 0, 64, 0), window, 200, utilization);
  report_target("streaming_per_bank", 100.0 * utilization, 90.0, 1'b1, "%");
  expect_true(rules.refresh_commands[0] > 0 && rules.refresh_commands[1] > 0,
              "no refresh during the streaming window");

  // all-bank figure, reported beside it
  default_settings();
  apply_reset(10);
  initialize();
  stream_reads(line_address(1'b0, 0, 64, 0), window, 200, utilization);
  $display("REPORT streaming_all_bank: measured %0.3f%%", 100.0 * utilization);
endtask

task test_target_random_read();
  longint unsigned start_acts;
  longint unsigned start_cycle;
  int window;
  real rate;
  real limit;
  default_settings();
  refresh_enable = 1'b0;
  page_policy = PAGE_ADAPTIVE;
  apply_reset(10);
  initialize();
  order.start(age_cap);
  window = 6000;
  start_cycle = cycle + 1000;
  start_acts = 0;
  while (cycle < start_cycle + window) begin
    while (ar_queue.size() < 4)
    send_read(make_burst(
              1'b0,
              $urandom_range(
                  0, id_count - 1
              ),
              random_line_address() + 32 * $urandom_range(
                  0, 1
              ),
              0,
              5,
              BURST_INCR
              ));
    @(posedge vif.clk);
    if (cycle == start_cycle) start_acts = rules.act_count[0] + rules.act_count[1];
  end
  rate  = real'(rules.act_count[0] + rules.act_count[1] - start_acts) / real'(2 * window);
  limit = 2.0 * ((1.0 / timing.trrd < 4.0 / timing.tfaw) ? 1.0 / timing.trrd : 4.0 / timing.tfaw);
  wait_idle(20000, "random reads");
  report_target("random_read_act_rate", rate, 0.95 * limit, 1'b1, " ACT/slot");
endtask

// reads to distinct banks and fresh rows, so every read needs its own ACT
task act_bound_pattern(string name, int count, bit report = 1'b1);
  int row;
  longint unsigned late_before;
  longint unsigned measured_before;
  row = 0;
  late_before = rules.late_acts;
  measured_before = rules.measured_acts;
  rules.measure_acts = 1'b1;
  for (int i = 0; i < count; i++) begin
    int bank;
    bank = (i / 2) % num_banks;
    if (i % (2 * num_banks) == 0) row++;
    send_read(make_burst(
              1'b0,
              i % id_count,
              line_address(
                  1'(i % 2), bank, row, i % 16
              ) + 32 * (i % 2),
              0,
              5,
              BURST_INCR
              ));
    while (ar_queue.size() > 4) @(posedge vif.clk);
  end
  wait_idle(40000, name);
  rules.measure_acts = 1'b0;
  $display("%s: %0d ACTs measured, %0d late", name, rules.measured_acts - measured_before,
           rules.late_acts - late_before);
  expect_true(rules.measured_acts - measured_before >= count - 4, $sformatf(
              "%s: only %0d of %0d ACTs matched their requests",
              name,
              rules.measured_acts - measured_before,
              count
              ));
  if (report) report_target(name, real'(rules.late_acts - late_before), 0.0, 1'b0, " late ACTs");
endtask

task relock_timing();
  reg_write(REG_CTRL, ctrl_value(1'b0, 1'b0));
  repeat (300) @(posedge vif.clk);
  reg_write(REG_TIM1, {8'(timing.tfaw), 8'(timing.trrd), 8'(timing.trc), 8'(timing.tras)});
  reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
endtask

task test_target_act_earliest();
  default_settings();
  refresh_enable = 1'b0;
  page_policy = PAGE_ADAPTIVE;
  apply_reset(10);
  initialize();
  act_bound_pattern("act_earliest_tfaw_bound", 600);
  timing.tfaw = 12;
  relock_timing();
  act_bound_pattern("act_earliest_trrd_bound", 600);
endtask

// consecutive ACTs of one PC on a tRRD-bound pattern (DR-7)
task test_dr07_act_spacing();
  longint unsigned acts_before;
  longint unsigned start_cycle;
  real gap;
  default_settings();
  refresh_enable = 1'b0;
  page_policy = PAGE_ADAPTIVE;
  timing.tfaw = 12;
  apply_reset(10);
  initialize();
  fork
    act_bound_pattern("act_spacing_trrd_bound", 800, 1'b0);
    begin
      repeat (300) @(posedge vif.clk);
      acts_before = rules.act_count[0];
      start_cycle = cycle;
      repeat (400) @(posedge vif.clk);
      gap = real'(2 * (cycle - start_cycle)) / real'(rules.act_count[0] - acts_before + 1);
      report_target("act_spacing_pc0", gap, real'(timing.trrd) + 0.25, 1'b0, " slots");
    end
  join
endtask

task test_target_idle_latency();
  int open_worst;
  int closed_worst;
  default_settings();
  refresh_enable = 1'b0;
  apply_reset(10);
  initialize();
  open_worst   = 0;
  closed_worst = 0;
  for (int i = 0; i < 6; i++) begin
    longint unsigned address;
    int latency;

    // open the row with a write, then read another line of it
    address = line_address(1'(i % 2), 2 + i, 30 + i, 0);
    write_line(address, 1);
    wait_idle(4000, "row opening write");
    repeat (100) @(posedge vif.clk);
    read_line(address + 64 * 2 * (1 + i % 7), 2);
    while (vif.r_valid !== 1'b1) @(posedge vif.clk);
    latency = int'(cycle - last_ar_cycle);
    if (latency > open_worst) open_worst = latency;
    wait_idle(4000, "open-row read");
    repeat (100) @(posedge vif.clk);

    // a bank that has not been opened
    read_line(line_address(1'(i % 2), 10 + i, 50 + i, 3), 3);
    while (vif.r_valid !== 1'b1) @(posedge vif.clk);
    latency = int'(cycle - last_ar_cycle);
    if (latency > closed_worst) closed_worst = latency;
    wait_idle(4000, "closed-bank read");
    repeat (100) @(posedge vif.clk);
  end
  report_target("idle_latency_open_row", real'(open_worst), real'((timing.rl + 1) / 2 + 10), 1'b0,
                " cycles");
  $display("REPORT idle_latency_closed_bank: measured %0d cycles, budget %0d", closed_worst,
           (timing.rl + 1) / 2 + 10 + (timing.trcd + 1) / 2);
endtask

task run_test(string name);
  case (name)
    "test_smoke_rw": test_smoke_rw();
    "test_regs_reset": test_regs_reset();
    "test_bursts": test_bursts();
    "test_ordering_same_id": test_ordering_same_id();
    "test_ordering_mixed_ids": test_ordering_mixed_ids();
    "test_errors": test_errors();
    "test_random": test_random();
    "test_random_ecc": test_random_ecc();
    "test_write_latency_slots": test_write_latency_slots();
    "test_refresh_enable": test_refresh_enable();
    "test_ecc_errors": test_ecc_errors();
    "test_power_states": test_power_states();
    "test_parity_reports": test_parity_reports();
    "test_rmw_read_collision": test_rmw_read_collision();
    "test_temp_change_postponed": test_temp_change_postponed();
    "test_cattrip_writes_in_flight": test_cattrip_writes_in_flight();
    "test_dr01_refresh_under_hits": test_dr01_refresh_under_hits();
    "test_dr02_lone_partial_write": test_dr02_lone_partial_write();
    "test_dr02_narrow_write_burst": test_dr02_narrow_write_burst();
    "test_dr02_strided_partial_writes": test_dr02_strided_partial_writes();
    "test_dr03_aged_write": test_dr03_aged_write();
    "test_dr03_aged_read": test_dr03_aged_read();
    "test_dr03_staging_starvation": test_dr03_staging_starvation();
    "test_dr04_wdb_watermark": test_dr04_wdb_watermark();
    "test_dr05_pre_against_read": test_dr05_pre_against_read();
    "test_dr07_act_spacing": test_dr07_act_spacing();
    "test_dr08_outstanding_bursts": test_dr08_outstanding_bursts();
    "test_dr09_cattrip_self_refresh": test_dr09_cattrip_self_refresh();
    "test_dr09_cattrip_power_down": test_dr09_cattrip_power_down();
    "test_dr10_reset_in_refresh": test_dr10_reset_in_refresh();
    "test_dr10_reset_in_writes": test_dr10_reset_in_writes();
    "test_dr10_reset_in_self_refresh": test_dr10_reset_in_self_refresh();
    "test_dr11_rmw_double_bit": test_dr11_rmw_double_bit();
    "test_dr12_same_cycle_read_write": test_dr12_same_cycle_read_write();
    "test_dr13_aged_both_modes": test_dr13_aged_both_modes();
    "test_dr14_zero_strobe_beat": test_dr14_zero_strobe_beat();
    "test_lone_write_latency": test_lone_write_latency();
    "test_write_streaming": test_write_streaming();
    "test_write_streaming_ecc": test_write_streaming_ecc();
    "test_write_wl_range": test_write_wl_range();
    "test_mixed_stream": test_mixed_stream();
    "test_read_rl_range": test_read_rl_range();
    "test_power_down_abort": test_power_down_abort();
    "test_self_refresh_abort": test_self_refresh_abort();
    "test_cattrip_in_init": test_cattrip_in_init();
    "test_target_streaming": test_target_streaming();
    "test_target_random_read": test_target_random_read();
    "test_target_act_earliest": test_target_act_earliest();
    "test_target_idle_latency": test_target_idle_latency();
    "test_dr15_forward_release": test_dr15_forward_release();
    "test_dr16_bypass_behind_write": test_dr16_bypass_behind_write();
    "test_dr17_insert_at_issue": test_dr17_insert_at_issue();
    "test_dr18_back_to_back_picks": test_dr18_back_to_back_picks();
    "test_oldest_first_reads": test_oldest_first_reads();
    "test_age_cap_order": test_age_cap_order();
    "test_pc_fairness": test_pc_fairness();
    "test_parity_wd_pc0": test_parity_wd_pc0();
    "test_temp_sweep": test_temp_sweep();
    "test_init_no_mrs": test_init_no_mrs();
    "test_apb_unaligned": test_apb_unaligned();
    "test_pre_ref_one_cycle": test_pre_ref_one_cycle();
    "test_act_pre_col_one_cycle": test_act_pre_col_one_cycle();
    "test_dr19_staged_writes_other_row": test_dr19_staged_writes_other_row();
    "test_dr20_owner_under_hits": test_dr20_owner_under_hits();
    "test_dr21_lone_aged_write": test_dr21_lone_aged_write();
    "test_dr22_rob_behind_bypass": test_dr22_rob_behind_bypass();
    "test_dr23_refsb_own_bank": test_dr23_refsb_own_bank();
    "test_dr24_pull_in_at_hit": test_dr24_pull_in_at_hit();
    "test_dr25_pre_in_act_slot": test_dr25_pre_in_act_slot();
    "test_dr26_staging_holders": test_dr26_staging_holders();
    "test_review_stress": test_review_stress();
    "test_sre_wait_requests": test_sre_wait_requests();
    "test_dr27_act_pre_alternation": test_dr27_act_pre_alternation();
    "test_dr28_refresh_before_aged": test_dr28_refresh_before_aged();
    "test_dr29_write_stall_after_refsb": test_dr29_write_stall_after_refsb();
    "test_dr30_refsb_behind_acts": test_dr30_refsb_behind_acts();
    "test_ce_count_saturation": test_ce_count_saturation();
    "test_pd_idle_max": test_pd_idle_max();
    "test_timing_unusual_orders": test_timing_unusual_orders();
    "test_sr_request_during_refresh": test_sr_request_during_refresh();
    "test_dr31_refsb_round": test_dr31_refsb_round();
    "test_timing_lowered_in_wait": test_timing_lowered_in_wait();
    "test_cattrip_at_init_prea": test_cattrip_at_init_prea();
    "test_ref_stop_candidate": test_ref_stop_candidate();
    "test_shutdown_close_last": test_shutdown_close_last();
    "test_sre_short_interval": test_sre_short_interval();
    "test_act_back_to_back": test_act_back_to_back();
    "test_refresh_exit_debt_self_refresh": test_refresh_exit_debt_self_refresh();
    "test_refresh_exit_debt_power_down": test_refresh_exit_debt_power_down();
    default: begin
      $display("unknown test %s", name);
      $fatal(1, "TEST FAILED");
    end
  endcase
endtask
