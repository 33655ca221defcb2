// APB driver and the register programming sequence

thb_page_e page_policy = PAGE_OPEN;
int age_cap = 256;
int wr_high = 12;
int wr_low = 4;
int wdb_high = 24;
bit pd_enable = 1'b0;
int pd_idle = 64;
bit sr_enable = 1'b0;
bit sr_request = 1'b0;
int sr_idle = 4096;
bit [8:0] irq_enable = 9'h1FF;

task apb_access(bit write, bit [11:0] address, bit [31:0] write_data, output bit [31:0] read_data,
                output bit slverr);
  thb_apb_req_t request;
  @(posedge vif.clk);
  request = '0;
  request.psel = 1'b1;
  request.pwrite = write;
  request.paddr = address;
  request.pwdata = write_data;
  request.pstrb = 4'hF;
  vif.apb_req <= request;
  @(posedge vif.clk);
  request.penable = 1'b1;
  vif.apb_req <= request;
  @(posedge vif.clk);
  while (vif.apb_rsp.pready !== 1'b1) @(posedge vif.clk);
  read_data = vif.apb_rsp.prdata;
  slverr = vif.apb_rsp.pslverr;
  vif.apb_req <= '0;
endtask

task reg_write(bit [11:0] address, bit [31:0] value);
  bit [31:0] unused;
  bit slverr;
  apb_access(1'b1, address, value, unused, slverr);
  expect_true(slverr === 1'b0, $sformatf("APB write %h = %h answered with PSLVERR", address, value
              ));
endtask

task reg_read(bit [11:0] address, output bit [31:0] value);
  bit slverr;
  apb_access(1'b0, address, 32'h0, value, slverr);
  expect_true(slverr === 1'b0, $sformatf("APB read %h answered with PSLVERR", address));
endtask

function bit [31:0] ctrl_value(bit enable, bit init);
  bit [31:0] value;
  value = '0;
  value[CTRL_ENABLE] = enable;
  value[CTRL_INIT] = init;
  value[CTRL_ECC_EN] = ecc_mode;
  value[CTRL_REF_EN] = refresh_enable;
  value[CTRL_PD_EN] = pd_enable;
  value[CTRL_SR_EN] = sr_enable;
  value[CTRL_SR_REQ] = sr_request;
  return value;
endfunction

function bit [31:0] temp_rate_value();
  bit [31:0] value;
  value = '0;
  for (int code = 0; code < NUM_TEMP_CODES; code++) value[4*code+:3] = temp_rate[code];
  return value;
endfunction

// timing, map, scheduler, refresh, power and init registers from the bench settings
task program_registers();
  bit [31:0] mr_word;
  reg_write(REG_TIM0, {8'(timing.trp), 8'(timing.trcd), 8'(timing.wl), 8'(timing.rl)});
  reg_write(REG_TIM1, {8'(timing.tfaw), 8'(timing.trrd), 8'(timing.trc), 8'(timing.tras)});
  reg_write(REG_TIM2, {8'(timing.twr), 8'(timing.trtw), 8'(timing.twtr), 8'(timing.tccd)});
  reg_write(REG_TIM3, {8'(timing.tcke), 8'(timing.txp), 8'(timing.trrefd), 8'(timing.trtp)});
  reg_write(REG_TIM4, {6'd0, 10'(timing.txs), 8'd0, 8'(timing.tmrd)});
  reg_write(REG_TIM5, {6'd0, 10'(timing.trfcsb), 6'd0, 10'(timing.trfc)});
  reg_write(REG_TIM6, {16'd0, 16'(timing.trefi)});
  reg_write(REG_MAP0, 32'(5 + $clog2(num_banks)) << 8);
  reg_write(REG_MAP1, 32'h0403_0201);
  reg_write(REG_MAP2, 32'h0807_0605);
  reg_write(REG_MAP3, 32'h0000_0009);
  reg_write(REG_SCHED0, {16'(age_cap), 14'd0, 2'(page_policy)});
  reg_write(REG_SCHED1, {10'd0, 6'(wdb_high), 1'b0, 7'(wr_low), 1'b0, 7'(wr_high)});
  reg_write(REG_REF_CTRL, {
            12'd0, 4'(refresh_pull_in), 4'd0, 4'(refresh_postpone), 7'd0, refresh_per_bank});
  reg_write(REG_TEMP_RATE, temp_rate_value());
  reg_write(REG_PD_IDLE, 32'(pd_idle));
  reg_write(REG_SR_IDLE, 32'(sr_idle));
  reg_write(REG_INIT_RESET, 32'(reset_hold_cycles));
  reg_write(REG_INIT_DELAY, 32'(power_up_cycles));
  reg_write(REG_MR_EN, 32'(mr_enable));
  for (int m = 0; m < NUM_MR / 4; m++) begin
    mr_word = '0;
    for (int j = 0; j < 4; j++) mr_word[8*j+:8] = mr_value[4*m+j];
    reg_write(REG_MR_VAL0 + 12'(4 * m), mr_word);
  end
  reg_write(REG_INT_ENABLE, 32'(irq_enable));
endtask

// program, enable, start init and wait for it
task initialize(int limit = 20000);
  bit [31:0] status;
  int polls;
  program_registers();
  reg_write(REG_CTRL, ctrl_value(1'b1, 1'b0));
  reg_write(REG_CTRL, ctrl_value(1'b1, 1'b1));
  rules.init_start = longint'(cycle) + 1;
  status = '0;
  polls = 0;
  while (!status[STATUS_INIT_DONE] && polls < limit) begin
    reg_read(REG_STATUS, status);
    polls++;
  end
  expect_true(status[STATUS_INIT_DONE], "init sequence did not complete");

  // the last MRS reaches the PHY in the cycle after it is chosen
  repeat (2) @(posedge vif.clk);
  expect_true(rules.init_complete, "init done before the device saw PREA and every enabled MRS");
  model.error_mode = 1'b0;
endtask

// bench defaults for a fast init
task default_settings();
  timing = reference_timing();
  ecc_mode = 1'b0;
  refresh_enable = 1'b1;
  refresh_per_bank = 1'b0;
  refresh_postpone = 8;
  refresh_pull_in = 4;
  reset_hold_cycles = 16;
  power_up_cycles = 8;
  mr_enable = 16'h000F;
  for (int i = 0; i < NUM_MR; i++) mr_value[i] = 8'(8'h11 * (i + 1));
  page_policy = PAGE_OPEN;
  age_cap = 256;
  wr_high = 12;
  wr_low = 4;
  wdb_high = 24;
  pd_enable = 1'b0;
  pd_idle = 64;
  sr_enable = 1'b0;
  sr_request = 1'b0;
  sr_idle = 4096;
  irq_enable = 9'h1FF;
  valid_gap_percent = 0;
  ready_percent = 100;
  for (int code = 0; code < NUM_TEMP_CODES; code++) temp_rate[code] = RATE_NORMAL;
  temp_level = 3'd0;
  phy_ready_level = 1'b1;
endtask
