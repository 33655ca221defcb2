// tests aimed at cover points of the test plan

int pre_ref_cycles;
int act_pre_col_cycles;

function bit row_is_precharge(thb_row_cmd_e cmd);
  return cmd inside {ROW_PRE, ROW_PREA};
endfunction

function bit row_is_refresh(thb_row_cmd_e cmd);
  return cmd inside {ROW_REF, ROW_REFSB};
endfunction

function bit col_is_access(thb_col_cmd_e cmd);
  return cmd inside {COL_RD, COL_RDA, COL_WR, COL_WRA};
endfunction

// cycles with a precharge and a refresh, and with an ACT, a precharge and a column command
task count_shared_cycles(ref bit done);
  pre_ref_cycles = 0;
  act_pre_col_cycles = 0;
  while (!done) begin
    bit act;
    bit precharge;
    bit access;
    @(posedge vif.clk);
    if (vif.rst_n !== 1'b1 || vif.phy_req.cke !== 1'b1) continue;
    if (row_is_precharge(vif.phy_req.row[0].cmd) && row_is_refresh(vif.phy_req.row[1].cmd))
      pre_ref_cycles++;
    act = 1'b0;
    precharge = 1'b0;
    access = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      act |= vif.phy_req.row[s].cmd == ROW_ACT;
      precharge |= row_is_precharge(vif.phy_req.row[s].cmd);
      access |= col_is_access(vif.phy_req.col[s].cmd);
    end
    if (act && precharge && access) act_pre_col_cycles++;
  end
endtask

// irq is a register, so it follows INT_STATUS a cycle later
task expect_irq(bit level, string what);
  int waited;
  waited = 0;
  while (vif.irq !== level && waited < 4) begin
    @(posedge vif.clk);
    waited++;
  end
  expect_true(vif.irq === level, $sformatf("irq %b %s", vif.irq, what));
endtask

// write-data parity
task test_parity_wd_pc0();
  bit [31:0] value;
  longint unsigned first_cycle;
  default_settings();
  apply_reset(10);
  initialize();
  reg_write(REG_INT_STATUS, 32'h1FF);
  expect_irq(1'b0, "with no interrupt pending");

  // PC0 alone, nothing else in the cycle
  @(posedge vif.clk);
  par_wd_pulse = 2'b01;
  repeat (2) @(posedge vif.clk);
  expect_irq(1'b1, "after a write-data parity report");
  expect_register(REG_PAR_WD_COUNT, 32'd1, "PAR_WD_COUNT after one PC0 report");
  expect_register(REG_PAR_CA_COUNT, 32'd0, "PAR_CA_COUNT with no CA report");
  expect_register(REG_PAR_RD_COUNT, 32'd0, "PAR_RD_COUNT with no RD report");
  reg_read(REG_PAR_FIRST, value);
  expect_true(value === 32'h0000_0121, $sformatf(
              "PAR_FIRST %h, expected valid, kind WD, PC0 (00000121)", value));
  reg_read(REG_PAR_STAMP, value);
  first_cycle = parity_first_cycle - longint'(release_cycle);
  expect_true(longint'(value) >= first_cycle - 1 && longint'(value) <= first_cycle + 1, $sformatf(
              "PAR_STAMP %0d, first report %0d cycles after the release", value, first_cycle));
  reg_read(REG_INT_STATUS, value);
  expect_true(value === 32'(1 << IRQ_PAR_WD), $sformatf(
              "INT_STATUS %h after a write-data parity report alone", value));

  // both PCs and an RD report in one cycle, then PC0 again
  par_wd_pulse = 2'b11;
  par_rd_pulse = 2'b01;
  repeat (3) @(posedge vif.clk);
  par_wd_pulse = 2'b01;
  repeat (3) @(posedge vif.clk);
  expect_register(REG_PAR_WD_COUNT, 32'd4, "PAR_WD_COUNT after four reports");
  expect_register(REG_PAR_RD_COUNT, 32'd1, "PAR_RD_COUNT after one report");
  expect_register(REG_PAR_CA_COUNT, 32'd0, "PAR_CA_COUNT with no CA report");
  reg_read(REG_PAR_FIRST, value);
  expect_true(value === 32'h0000_0121, $sformatf("PAR_FIRST %h changed by later reports", value));

  // clearing the bit drops irq
  reg_write(REG_INT_STATUS, 32'h1FF);
  expect_irq(1'b0, "after every interrupt was cleared");

  // traffic after the reports
  for (int i = 0; i < 4; i++) write_line(line_address(1'(i % 2), 3 + i, 20, i), 1);
  wait_idle(4000, "writes after parity reports");
  for (int i = 0; i < 4; i++) read_line(line_address(1'(i % 2), 3 + i, 20, i), 2);
  wait_idle(4000, "reads after parity reports");
endtask

// refresh interval of a TEMP code in slots, from the rate table rule
function longint temp_interval(bit [TEMP_WIDTH-1:0] code);
  longint interval;
  interval = longint'(timing.trefi);
  case (int'(temp_rate[code]))
    0: interval = interval << 2;
    1: interval = interval << 1;
    3: interval = interval >> 1;
    4: interval = interval >> 2;
    default: ;
  endcase
  return interval;
endfunction

// each TEMP code in turn, counting the REFs it gives
task test_temp_sweep();
  int codes[NUM_TEMP_CODES];
  int periods;
  bit [31:0] value;
  default_settings();

  // one rate value per code, 5 to 7 included; no pull-in and urgency at a debt of one
  for (int code = 0; code < NUM_TEMP_CODES; code++) temp_rate[code] = thb_rate_e'((code + 2) % 8);
  refresh_pull_in  = 0;
  refresh_postpone = 1;
  apply_reset(10);
  initialize();
  reg_read(REG_TEMP_RATE, value);
  expect_true(value === 32'h1076_5432, $sformatf("TEMP_RATE reads %h, written 10765432", value));

  // large and small steps of the interval in both directions
  codes   = '{0, 5, 2, 7, 4, 1, 6, 3};
  periods = 6;
  foreach (codes[k]) begin
    bit [TEMP_WIDTH-1:0] code;
    longint interval;
    int window;
    int start_count[NUM_PC];
    int waited;
    code = codes[k];
    interval = temp_interval(code);
    window = periods * int'((interval + 1) / 2);

    // change the code with no refresh owed, so the change cannot push the debt past its limit
    waited = 0;
    while ((rules.debt[0] > 0 || rules.debt[1] > 0) && waited < 4000) begin
      @(posedge vif.clk);
      waited++;
    end
    expect_true(waited < 4000, "refresh debt stayed positive before a TEMP change");
    temp_level = code;
    repeat (4) @(posedge vif.clk);

    for (int pc = 0; pc < NUM_PC; pc++) start_count[pc] = rules.refresh_commands[pc];
    for (int i = 0; i < 4; i++) write_line(line_address(1'(i % 2), 2 * k + i % 2, 40 + k, i), 1);
    repeat (window / 2) @(posedge vif.clk);
    for (int i = 0; i < 4; i++) read_line(line_address(1'(i % 2), 2 * k + i % 2, 40 + k, i), 2);
    repeat (window - window / 2) @(posedge vif.clk);

    // the debt stays within 0 and 1, so the REFs match the intervals within one
    for (int pc = 0; pc < NUM_PC; pc++) begin
      int count;
      count = rules.refresh_commands[pc] - start_count[pc];
      $display("TEMP code %0d, rate field %0d: interval %0d slots, %0d cycles, PC%0d %0d REFs",
               code, temp_rate[code], interval, window, pc, count);
      expect_true(count >= periods - 1 && count <= periods + 1, $sformatf(
                  "TEMP code %0d (rate field %0d, interval %0d slots): PC%0d gave %0d REFs in %0d cycles, expected %0d to %0d",
                  code,
                  temp_rate[code],
                  interval,
                  pc,
                  count,
                  window,
                  periods - 1,
                  periods + 1
                  ));
    end
  end
  wait_idle(4000, "traffic of the TEMP sweep");
endtask

// an init sequence with MR_EN at zero, then one with only the last mode register
task init_and_watch(bit [NUM_MR-1:0] enable);
  bit done;
  longint prea_cycle[NUM_PC];
  longint irq_cycle;
  int mrs_count;
  bit [31:0] value;
  default_settings();
  mr_enable  = enable;
  irq_enable = 9'h001;
  apply_reset(10);
  done = 1'b0;
  prea_cycle = '{-1, -1};
  irq_cycle = -1;
  mrs_count = 0;
  fork
    initialize();
    while (!done) begin
      @(posedge vif.clk);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (vif.phy_req.row[s].cmd == ROW_PREA && prea_cycle[vif.phy_req.row[s].pc] < 0)
          prea_cycle[vif.phy_req.row[s].pc] = longint'(cycle);
        if (vif.phy_req.col[s].cmd == COL_MRS) mrs_count++;
      end
      if (vif.irq === 1'b1 && irq_cycle < 0) irq_cycle = longint'(cycle);
      if (irq_cycle >= 0 && cycle > irq_cycle + 20) done = 1'b1;
    end
  join
  $display("init with MR_EN %h: PREA at cycles %0d and %0d, %0d MRS, INIT_DONE irq at %0d", enable,
           prea_cycle[0], prea_cycle[1], mrs_count, irq_cycle);
  expect_true(prea_cycle[0] >= 0 && prea_cycle[1] >= prea_cycle[0], $sformatf(
              "init PREA to PC0 and PC1 at cycles %0d and %0d", prea_cycle[0], prea_cycle[1]));
  expect_true(mrs_count == $countones(enable), $sformatf(
              "%0d MRS in the init sequence, MR_EN %h", mrs_count, enable));
  expect_true(irq_cycle >= 0 && irq_cycle >= prea_cycle[1], $sformatf(
              "INIT_DONE interrupt at cycle %0d, PREA to PC1 at %0d", irq_cycle, prea_cycle[1]));
  reg_read(REG_INT_STATUS, value);
  expect_true(value === 32'(1 << IRQ_INIT_DONE), $sformatf("INT_STATUS %h after init", value));
  expect_register(REG_MR_EN, 32'(enable), "MR_EN after init");

  // traffic on both PCs from the first cycles after init
  for (int i = 0; i < 8; i++) write_line(line_address(1'(i % 2), i, 7, i), 1);
  for (int i = 0; i < 8; i++) read_line(line_address(1'(i % 2), i, 7, i), 2);
  wait_idle(4000, "traffic after init");
  check_device_image();
endtask

task test_init_no_mrs();
  init_and_watch('0);
  init_and_watch(16'h8000);
endtask

// APB accesses at addresses that are not 4-byte aligned
task unaligned_accesses(tb_reg_t regs[$], bit [31:0] pattern);
  bit [31:0] value;
  bit slverr;
  foreach (regs[i]) begin
    for (int low = 1; low < 4; low++) begin
      bit [11:0] address;
      address = regs[i].offset + 12'(low);
      apb_access(1'b0, address, 32'h0, value, slverr);
      expect_true(slverr === 1'b1 && value === 32'h0, $sformatf(
                  "unaligned read %h (%s): PSLVERR %b data %h", address, regs[i].name, slverr, value
                  ));
      apb_access(1'b1, address, pattern, value, slverr);
      expect_true(slverr === 1'b1, $sformatf(
                  "unaligned write %h (%s) of %h: no PSLVERR", address, regs[i].name, pattern));
    end
  end
endtask

task test_apb_unaligned();
  tb_reg_t regs[$];
  bit [31:0] value;
  bit [31:0] saved[$];
  bit slverr;
  bit [11:0] outside[$];
  outside = '{12'h019, 12'h03E, 12'h0E7, 12'h101, 12'hFFD, 12'hFFF};
  default_settings();
  apply_reset(10);
  register_table(regs, num_banks, queue_depth, row_width, id_width);

  // disabled: every register keeps its reset value
  unaligned_accesses(regs, 32'hFFFF_FFFF);
  unaligned_accesses(regs, 32'h0000_0000);
  foreach (regs[i]) begin
    reg_read(regs[i].offset, value);
    expect_true(
        value === regs[i].reset, $sformatf(
        "%s reads %h after unaligned writes, reset value %h", regs[i].name, value, regs[i].reset));
  end

  // unaligned and outside the map
  foreach (outside[i]) begin
    apb_access(1'b0, outside[i], 32'h0, value, slverr);
    expect_true(slverr === 1'b1 && value === 32'h0, $sformatf(
                "unaligned unmapped read %h: PSLVERR %b data %h", outside[i], slverr, value));
    apb_access(1'b1, outside[i], 32'hFFFF_FFFF, value, slverr);
    expect_true(slverr === 1'b1, $sformatf("unaligned unmapped write %h: no PSLVERR", outside[i]));
  end

  // enabled, with the INIT_DONE bit pending and live registers set
  default_settings();
  initialize();
  for (int code = 0; code < NUM_TEMP_CODES; code++) temp_rate[code] = thb_rate_e'((code + 1) % 5);
  temp_rate[0] = RATE_NORMAL;
  reg_write(REG_TEMP_RATE, temp_rate_value());
  reg_write(REG_PD_IDLE, 32'h0000_1234);
  saved.delete();
  foreach (regs[i]) begin
    reg_read(regs[i].offset, value);
    saved.push_back(value);
    if (regs[i].offset == REG_INT_STATUS)
      expect_true(value[IRQ_INIT_DONE] === 1'b1, $sformatf("INT_STATUS %h after init", value));
  end
  unaligned_accesses(regs, 32'hFFFF_FFFF);
  unaligned_accesses(regs, 32'h0000_0000);
  foreach (regs[i]) begin
    // status and logs may move with refresh, so only the written registers are compared
    if (regs[i].access == ACCESS_RO) continue;
    reg_read(regs[i].offset, value);
    expect_true(value === saved[i], $sformatf(
                "%s reads %h after unaligned writes, %h before", regs[i].name, value, saved[i]));
  end

  // aligned accesses and traffic still work
  apb_access(1'b0, REG_ID, 32'h0, value, slverr);
  expect_true(!slverr && value === 32'h5448_0100, $sformatf(
              "ID after unaligned accesses: PSLVERR %b data %h", slverr, value));
  for (int i = 0; i < 4; i++) write_line(line_address(1'(i % 2), i, 9, i), 1);
  for (int i = 0; i < 4; i++) read_line(line_address(1'(i % 2), i, 9, i), 2);
  wait_idle(4000, "traffic after unaligned accesses");
endtask

// reads that each need a PRE and an ACT: the row moves on whenever a bank comes round again
task miss_reads(bit pc, int banks, int count, int queued, longint unsigned stop = '1);
  for (int i = 0; i < count && cycle < stop; i++) begin
    read_line(line_address(pc, i % banks, 100 + (i / banks) % 50, (i * 5) % 16), i % id_count);
    while (ar_queue.size() > queued) @(posedge vif.clk);
  end
endtask

// the same for full-line writes, on rows of their own
task miss_writes(bit pc, int banks, int count, int queued);
  for (int i = 0; i < count; i++) begin
    write_line(line_address(pc, i % banks, 300 + (i / banks) % 50, (i * 3) % 16), i % id_count);
    while (aw_queue.size() > queued) @(posedge vif.clk);
  end
endtask

// one read now and then, which leaves a bank open for the next refresh to close
task sparse_reads(bit pc, int count, int gap);
  for (int i = 0; i < count; i++) begin
    read_line(line_address(pc, (3 * i) % num_banks, 200 + i % 7, i % 16), 5);
    repeat (gap) @(posedge vif.clk);
  end
endtask

// An odd tRP places an ACT or a REF that waits for a PRE in slot 0 into slot 1 of a later
// cycle, where a command of the other PC can take slot 0. The fourfold rate gives more REFs.
task odd_precharge_start();
  default_settings();
  timing.trp = 13;
  timing.trc = 41;
  temp_rate[0] = RATE_QUAD;
  refresh_pull_in = 15;
  apply_reset(10);
  initialize();
endtask

// Row misses on PC0 while PC1 keeps a bank open, so that each REF of PC1 follows a PREA. The
// debts of both PCs rise in the same cycle, so each round first lets both pull in to the limit.
// PC0 then has no refresh due for the rest of the round and keeps issuing PREs while PC1 refreshes.
task test_pre_ref_one_cycle();
  bit done;
  int refreshes;
  longint unsigned acts;
  int busy;
  odd_precharge_start();
  refreshes = rules.refresh_commands[1];
  acts = rules.act_count[0];
  busy = (refresh_pull_in + refresh_postpone - 2) * int'(temp_interval(3'd0) / 2);
  done = 1'b0;
  fork
    count_shared_cycles(done);
    begin
      for (int round = 0; round < 3; round++) begin
        repeat ((refresh_pull_in + 2) * (timing.trfc / 2 + 10)) @(posedge vif.clk);
        fork
          miss_reads(1'b0, 16, busy, 16, cycle + longint'(busy));
          sparse_reads(1'b1, busy / 60, 60);
        join
        wait_idle(20000, "row misses on PC0 beside refreshes of PC1");
      end
      done = 1'b1;
    end
  join
  refreshes = rules.refresh_commands[1] - refreshes;
  acts = rules.act_count[0] - acts;
  $display(
      "REPORT pre_ref_one_cycle: %0d cycles with a PRE in slot 0 and a REF in slot 1, %0d REFs of PC1, %0d ACTs of PC0",
      pre_ref_cycles, refreshes, acts);
  expect_true(refreshes > 40 && acts > 5000, $sformatf(
              "pattern gave %0d REFs of PC1 and %0d ACTs of PC0", refreshes, acts));
endtask

// row misses of reads and writes on both PCs
task test_act_pre_col_one_cycle();
  bit done;
  odd_precharge_start();
  done = 1'b0;
  fork
    count_shared_cycles(done);
    begin
      fork
        miss_reads(1'b0, 8, 3000, 8);
        miss_reads(1'b1, 8, 3000, 8);
        miss_writes(1'b0, 4, 600, 4);
        miss_writes(1'b1, 4, 600, 4);
      join
      wait_idle(20000, "row misses on both PCs");
      done = 1'b1;
    end
  join
  $display("REPORT act_pre_col_one_cycle: %0d cycles with an ACT, a precharge and a column command",
           act_pre_col_cycles);
  expect_true(rules.act_count[0] > 1000 && rules.act_count[1] > 1000, $sformatf(
              "pattern gave %0d and %0d ACTs", rules.act_count[0], rules.act_count[1]));
  check_device_image();
endtask
