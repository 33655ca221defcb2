// the bench mixes int and longint arithmetic freely
/* verilator lint_off WIDTH */
module tb;

  import thb_pkg::*;
  import tb_pkg::*;
  import tb_rules_pkg::*;
  import tb_order_pkg::*;
  import tb_env_pkg::*;

  parameter int NUM_BANKS = 16;
  parameter int QUEUE_DEPTH = 32;
  parameter int ROW_WIDTH = 14;
  parameter int AXI_ID_WIDTH = 8;

  localparam thb_cfg_t CFG = '{
      NUM_BANKS: NUM_BANKS,
      QUEUE_DEPTH: QUEUE_DEPTH,
      ROW_WIDTH: ROW_WIDTH,
      AXI_ID_WIDTH: AXI_ID_WIDTH
  };

  localparam int CLOCK_PERIOD = 2353;
  localparam int ID_COUNT = (AXI_ID_WIDTH >= 16) ? 65536 : (1 << AXI_ID_WIDTH);

  // AXI types at the chosen ID width
  typedef struct packed {
    logic [AXI_ID_WIDTH-1:0]   id;
    logic [AXI_ADDR_WIDTH-1:0] addr;
    logic [7:0]                len;
    logic [2:0]                size;
    logic [1:0]                burst;
    logic                      lock;
    logic [3:0]                cache;
    logic [2:0]                prot;
    logic [3:0]                qos;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_WIDTH-1:0] data;
    logic [AXI_STRB_WIDTH-1:0] strb;
    logic                      last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_WIDTH-1:0] id;
    logic [1:0]              resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_WIDTH-1:0]   id;
    logic [AXI_DATA_WIDTH-1:0] data;
    logic [1:0]                resp;
    logic                      last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    logic   b_valid;
    axi_b_t b;
    logic   ar_ready;
    logic   r_valid;
    axi_r_t r;
  } axi_rsp_t;

  logic clk = 1'b0;
  logic rst_n;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  thb_apb_req_t apb_req;
  thb_apb_rsp_t apb_rsp;
  thb_phy_req_t phy_req;
  thb_phy_rsp_t phy_rsp;
  logic irq;

  tb_if bus (.clk(clk));

  // A two-state start gives rst_n no falling edge at time zero, so the asynchronous reset would
  // wait for the first clock edge. Reset is therefore asserted with an edge just after time zero.
  initial begin
    bus.rst_n = 1'b1;
    bus.apb_req = '0;
    env.vif = bus;
    #1 bus.rst_n = 1'b0;
  end

  assign rst_n = bus.rst_n;
  assign apb_req = bus.apb_req;
  assign bus.apb_rsp = apb_rsp;
  assign bus.phy_req = phy_req;
  assign bus.phy_rsp = phy_rsp;
  assign bus.irq = irq;
  assign bus.r_valid = axi_rsp.r_valid;

  // clock and cycle count
  initial begin
    forever begin
      #(CLOCK_PERIOD / 2) clk = 1'b1;
      #(CLOCK_PERIOD - CLOCK_PERIOD / 2) clk = 1'b0;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  longint unsigned timeout_cycles = 400000;

  always @(posedge clk) begin
    if (cycle > timeout_cycles) begin
      $display("watchdog: test ran past %0d cycles", timeout_cycles);
      $fatal(1, "TEST FAILED");
    end
  end

  thb_top #(
      .CFG(CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .apb_req_t(thb_apb_req_t),
      .apb_rsp_t(thb_apb_rsp_t),
      .phy_req_t(thb_phy_req_t),
      .phy_rsp_t(thb_phy_rsp_t)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .axi_req(axi_req),
      .axi_rsp(axi_rsp),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp),
      .phy_req(phy_req),
      .phy_rsp(phy_rsp),
      .irq(irq)
  );

  tb_phy u_phy (
      .clk(clk),
      .phy_req(phy_req),
      .phy_rsp(phy_rsp)
  );

  tb_checker u_checker (
      .clk(clk),
      .phy_req(phy_req),
      .phy_rsp(phy_rsp),
      .irq(irq)
  );

  tb_cover #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_cover (
      .clk(clk),
      .rst_n(rst_n),
      .axi_req(axi_req),
      .axi_rsp(axi_rsp),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp),
      .phy_req(phy_req),
      .phy_rsp(phy_rsp),
      .irq(irq)
  );

  `include "tb_axi.svh"

  // Scheduler offers that the timing engine allows in a slot, taken from the unit interface of
  // the top level. A command placed in cycle n is on phy_req in cycle n + 1, so the monitor
  // gets the offers one cycle late.
  bit act_offer_now[NUM_PC];
  bit column_offer_now[NUM_PC];
  always @(negedge clk) begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      int row_index;
      int column_index;
      row_index = (pc == 0) ? RC_ACT0 : RC_ACT1;
      column_index = (pc == 0) ? CC_PC0 : CC_PC1;
      order.act_offer[pc] = act_offer_now[pc];
      order.column_offer[pc] = column_offer_now[pc];
      act_offer_now[pc] = u_dut.row_cand[row_index].valid === 1'b1 &&
          u_dut.row_cand[row_index].cmd == ROW_ACT && u_dut.row_ok[row_index] != '0;
      column_offer_now[pc] = u_dut.col_cand[column_index].valid === 1'b1 &&
          u_dut.col_cand[column_index].cmd inside {COL_RD, COL_RDA, COL_WR, COL_WRA} &&
          u_dut.col_ok[column_index] != '0;
    end
  end

  // reset, ready and valid quiet during reset and the cycle after
  logic rst_n_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n || !rst_n_seen) begin
      if (axi_rsp.aw_ready !== 1'b0 || axi_rsp.w_ready !== 1'b0 || axi_rsp.ar_ready !== 1'b0 ||
          axi_rsp.b_valid !== 1'b0 || axi_rsp.r_valid !== 1'b0 || apb_rsp.pready !== 1'b0 ||
          irq !== 1'b0 || phy_req.dram_rst_n !== 1'b0 || phy_req.cke !== 1'b0)
        fail_check(
            "ready, valid, irq, dram_rst_n or cke not low in reset or the first cycle after");
      else pass_check();
    end
    rst_n_seen <= rst_n;
  end

  // control outputs known from the first reset on
  bit reset_applied = 1'b0;
  always @(posedge clk) begin
    logic [NUM_PC*NUM_SLOTS-1:0] write_valid;
    for (int pc = 0; pc < NUM_PC; pc++)
    for (int s = 0; s < NUM_SLOTS; s++) write_valid[pc*NUM_SLOTS+s] = phy_req.wdata[pc][s].valid;
    if (rst_n === 1'b0) reset_applied = 1'b1;
    if (reset_applied) begin
      if ($isunknown(
              {
                axi_rsp.aw_ready,
                axi_rsp.w_ready,
                axi_rsp.b_valid,
                axi_rsp.ar_ready,
                axi_rsp.r_valid,
                apb_rsp.pready,
                phy_req.row[0].cmd,
                phy_req.row[1].cmd,
                phy_req.col[0].cmd,
                phy_req.col[1].cmd,
                write_valid,
                phy_req.dram_rst_n,
                phy_req.cke,
                irq
              }
          ))
        fail_check($sformatf(
                   "unknown control output: AW, W and AR ready %b%b%b, B and R valid %b%b, pready %b row %h %h col %h %h wdata valid %b dram_rst_n %b cke %b irq %b",
                   axi_rsp.aw_ready,
                   axi_rsp.w_ready,
                   axi_rsp.ar_ready,
                   axi_rsp.b_valid,
                   axi_rsp.r_valid,
                   apb_rsp.pready,
                   phy_req.row[0].cmd,
                   phy_req.row[1].cmd,
                   phy_req.col[0].cmd,
                   phy_req.col[1].cmd,
                   write_valid,
                   phy_req.dram_rst_n,
                   phy_req.cke,
                   irq
                   ));
      else pass_check();
    end
  end

  task automatic finish_test();
    repeat (20) @(posedge clk);
    order.finish();
    if (error_count == 0 && check_count > 0) begin
      $display("%0d checks, %0d R beats, %0d reads and %0d writes completed in %0d cycles",
               check_count, model.beats_checked, model.reads_done, model.writes_done, cycle);
      $display("TEST PASSED");
    end else begin
      if (check_count == 0) $error("no check ran");
      $display("%0d errors in %0d checks", error_count, check_count);
      $fatal(1, "TEST FAILED");
    end
    $finish;
  endtask

  initial begin
    string name;
    int seed;
    longint unsigned timeout_value;
    if ($value$plusargs("SEED=%d", seed)) process::self().srandom(seed);
    if ($value$plusargs("TIMEOUT=%d", timeout_value)) timeout_cycles = timeout_value;
    if (!$value$plusargs("TEST=%s", name)) name = "test_smoke_rw";
    num_banks = NUM_BANKS;
    row_width = ROW_WIDTH;
    env.id_count = ID_COUNT;
    env.id_width = AXI_ID_WIDTH;
    env.queue_depth = QUEUE_DEPTH;
    for (int i = 0; i < NUM_TEMP_CODES; i++) temp_rate[i] = RATE_NORMAL;
    $display("test %s: NUM_BANKS %0d QUEUE_DEPTH %0d ROW_WIDTH %0d AXI_ID_WIDTH %0d", name,
             NUM_BANKS, QUEUE_DEPTH, ROW_WIDTH, AXI_ID_WIDTH);
    env.run_test(name);
    finish_test();
  end

endmodule
