// smoke tests

task test_smoke_rw();
  longint unsigned address[$];
  tb_burst burst;
  start();

  // full lines on both PCs and several banks
  for (int i = 0; i < 8; i++) begin
    address.push_back(line_address(1'(i % 2), (3 * i) % num_banks, 5 + i, i));
    write_line(address[i], i % id_count);
  end
  wait_idle(20000, "smoke writes");
  for (int i = 0; i < 8; i++) read_line(address[i], (7 - i) % id_count);
  wait_idle(20000, "smoke reads");

  // a line never written reads zero
  read_line(line_address(1'b1, num_banks - 1, 100, 15), 3 % id_count);

  // partial and narrow beats over a written line
  burst = make_burst(1'b1, 1, address[0] + 8, 3, 3, BURST_INCR);
  burst.fill(1'b0);
  send_write(burst);
  wait_idle(20000, "narrow write");
  send_read(make_burst(1'b0, 0, address[0], 7, 3, BURST_INCR));
  send_read(make_burst(1'b0, 0, address[0], 0, 6, BURST_INCR));
  wait_idle(20000, "narrow reads");
  expect_true(model.beats_checked >= 18, $sformatf(
              "smoke test checked %0d R beats, sent 18", model.beats_checked));
  check_device_image();
endtask

task test_regs_reset();
  tb_reg_t regs[$];
  bit [31:0] value;
  bit [31:0] unused;
  bit slverr;
  bit [11:0] unmapped[$];
  apply_reset(10);
  register_table(regs, num_banks, queue_depth, row_width, id_width);

  // reset values
  foreach (regs[i]) begin
    apb_access(1'b0, regs[i].offset, 32'h0, value, slverr);
    expect_true(!slverr, $sformatf("%s read answered with PSLVERR", regs[i].name));
    expect_true(value === regs[i].reset, $sformatf(
                "%s reset value %h, expected %h", regs[i].name, value, regs[i].reset));
  end

  // access types with the controller disabled
  foreach (regs[i]) begin
    if (regs[i].name == "CTRL") continue;
    case (regs[i].access)
      ACCESS_RO: begin
        apb_access(1'b1, regs[i].offset, ~regs[i].reset, unused, slverr);
        expect_true(!slverr, $sformatf("%s write (read-only) answered with PSLVERR", regs[i].name));
        reg_read(regs[i].offset, value);
        expect_true(value === regs[i].reset, $sformatf(
                    "%s is read-only but changed to %h", regs[i].name, value));
      end
      ACCESS_RW: begin
        reg_write(regs[i].offset, 32'hFFFF_FFFF);
        reg_read(regs[i].offset, value);
        expect_true(value === regs[i].mask, $sformatf(
                    "%s after writing ones reads %h, expected %h", regs[i].name, value, regs[i].mask
                    ));
        reg_write(regs[i].offset, 32'h0);
        reg_read(regs[i].offset, value);
        expect_true(value === 32'h0, $sformatf("%s after writing zero reads %h", regs[i].name, value
                    ));
        reg_write(regs[i].offset, regs[i].reset);
        reg_read(regs[i].offset, value);
        expect_true(value === regs[i].reset, $sformatf("%s restored reads %h", regs[i].name, value
                    ));
      end
      ACCESS_W1C: begin
        reg_write(regs[i].offset, 32'hFFFF_FFFF);
        reg_read(regs[i].offset, value);
        expect_true(value === 32'h0, $sformatf(
                    "%s with no event reads %h after a write of ones", regs[i].name, value));
      end
      default: ;
    endcase
  end

  // CTRL live bits and INIT
  reg_write(REG_CTRL, 32'h0000_007E);
  reg_read(REG_CTRL, value);
  expect_true(value === 32'h0000_007C, $sformatf(
              "CTRL reads %h after writing 7E, expected 7C", value));
  reg_write(REG_CTRL, 32'h0000_0008);
  reg_read(REG_STATUS, value);
  expect_true(value === 32'h0, $sformatf("STATUS %h after an INIT write without ENABLE", value));

  // locked registers while enabled
  reg_write(REG_CTRL, 32'h0000_0009);
  foreach (regs[i]) begin
    if (!regs[i].locked) continue;
    apb_access(1'b1, regs[i].offset, ~regs[i].reset & regs[i].mask, unused, slverr);
    expect_true(slverr === 1'b1, $sformatf(
                "%s write while enabled not answered with PSLVERR", regs[i].name));
    reg_read(regs[i].offset, value);
    expect_true(value === regs[i].reset, $sformatf(
                "%s changed to %h by a write while enabled", regs[i].name, value));
  end
  reg_write(REG_CTRL, 32'h0000_000D);
  reg_read(REG_CTRL, value);
  expect_true(value === 32'h0000_0009, $sformatf(
              "CTRL.ECC_EN changed while enabled (CTRL %h)", value));
  reg_write(REG_CTRL, 32'h0000_0004);
  reg_read(REG_CTRL, value);
  expect_true(value === 32'h0000_0000, $sformatf(
              "CTRL write clearing ENABLE changed the locked ECC_EN (CTRL %h)", value));
  reg_write(REG_CTRL, 32'h0000_0004);
  reg_read(REG_CTRL, value);
  expect_true(value === 32'h0000_0004, $sformatf(
              "CTRL.ECC_EN not written while disabled (CTRL %h)", value));
  reg_write(REG_CTRL, 32'h0000_0008);

  // unmapped addresses
  unmapped = '{
      12'h018,
      12'h01C,
      12'h03C,
      12'h058,
      12'h05C,
      12'h068,
      12'h078,
      12'h08C,
      12'h0B8,
      12'h0D4,
      12'h0E4,
      12'h100,
      12'h800,
      12'hFFC
  };
  foreach (unmapped[i]) begin
    apb_access(1'b0, unmapped[i], 32'h0, value, slverr);
    expect_true(slverr === 1'b1 && value === 32'h0, $sformatf(
                "unmapped read %h: PSLVERR %b data %h", unmapped[i], slverr, value));
    apb_access(1'b1, unmapped[i], 32'hFFFF_FFFF, value, slverr);
    expect_true(slverr === 1'b1, $sformatf("unmapped write %h: no PSLVERR", unmapped[i]));
  end

  // init-done interrupt
  default_settings();
  irq_enable = 9'h001;
  initialize();
  repeat (2) @(posedge vif.clk);
  reg_read(REG_INT_STATUS, value);
  expect_true(value[IRQ_INIT_DONE] === 1'b1, $sformatf("INT_STATUS %h after init", value));
  expect_true(vif.irq === 1'b1, "vif.irq low with INIT_DONE pending and enabled");
  reg_write(REG_INT_STATUS, 32'h1);
  reg_read(REG_INT_STATUS, value);
  expect_true(value[IRQ_INIT_DONE] === 1'b0, $sformatf(
              "INT_STATUS %h after clearing INIT_DONE", value));
  @(posedge vif.clk);
  expect_true(vif.irq === 1'b0, "vif.irq still high after INT_STATUS was cleared");
endtask
