module thb_regs
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT,
    parameter type apb_req_t = thb_apb_req_t,
    parameter type apb_rsp_t = thb_apb_rsp_t
) (
    input  logic          clk,
    input  logic          rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // PSTRB and PPROT are ignored, every write writes the whole register
    input  apb_req_t      apb_req,
    // verilator lint_on UNUSEDSIGNAL
    output apb_rsp_t      apb_rsp,
    output thb_rcfg_t     rcfg,
    output logic          init_done,
    output logic          dram_rst_n,
    output logic          init_cke,
    input  logic          phy_ready,
    output thb_row_cand_t init_row,
    output thb_col_cand_t init_col,
    input  logic          init_row_issue,
    input  logic          init_col_issue,
    input  thb_ref_stat_t ref_stat,
    input  thb_err_log_t  err_log,
    input  thb_irq_t      ecc_irq,
    input  thb_irq_t      ref_irq,
    output logic          irq
);

  localparam int unsigned WORD_WIDTH = APB_ADDR_WIDTH - 2;
  localparam int unsigned IRQ_WIDTH = $bits(thb_irq_t);
  localparam int unsigned INIT_COUNT_WIDTH = 24;
  localparam int unsigned BANK_BITS = $clog2(CFG.NUM_BANKS);
  localparam int unsigned LINE_BANK_BASE = 1 + LINE_COL_WIDTH;

  // word addresses
  localparam logic [WORD_WIDTH-1:0] W_ID = 10'h000;
  localparam logic [WORD_WIDTH-1:0] W_CONFIG = 10'h001;
  localparam logic [WORD_WIDTH-1:0] W_CTRL = 10'h002;
  localparam logic [WORD_WIDTH-1:0] W_STATUS = 10'h003;
  localparam logic [WORD_WIDTH-1:0] W_INT_STATUS = 10'h004;
  localparam logic [WORD_WIDTH-1:0] W_INT_ENABLE = 10'h005;
  localparam logic [WORD_WIDTH-1:0] W_TIM0 = 10'h008;
  localparam logic [WORD_WIDTH-1:0] W_TIM1 = 10'h009;
  localparam logic [WORD_WIDTH-1:0] W_TIM2 = 10'h00A;
  localparam logic [WORD_WIDTH-1:0] W_TIM3 = 10'h00B;
  localparam logic [WORD_WIDTH-1:0] W_TIM4 = 10'h00C;
  localparam logic [WORD_WIDTH-1:0] W_TIM5 = 10'h00D;
  localparam logic [WORD_WIDTH-1:0] W_TIM6 = 10'h00E;
  localparam logic [WORD_WIDTH-1:0] W_MAP0 = 10'h010;
  localparam logic [WORD_WIDTH-1:0] W_MAP1 = 10'h011;
  localparam logic [WORD_WIDTH-1:0] W_MAP2 = 10'h012;
  localparam logic [WORD_WIDTH-1:0] W_MAP3 = 10'h013;
  localparam logic [WORD_WIDTH-1:0] W_SCHED0 = 10'h014;
  localparam logic [WORD_WIDTH-1:0] W_SCHED1 = 10'h015;
  localparam logic [WORD_WIDTH-1:0] W_REF_CTRL = 10'h018;
  localparam logic [WORD_WIDTH-1:0] W_TEMP_RATE = 10'h019;
  localparam logic [WORD_WIDTH-1:0] W_PD_IDLE = 10'h01C;
  localparam logic [WORD_WIDTH-1:0] W_SR_IDLE = 10'h01D;
  localparam logic [WORD_WIDTH-1:0] W_INIT_RESET = 10'h020;
  localparam logic [WORD_WIDTH-1:0] W_INIT_DELAY = 10'h021;
  localparam logic [WORD_WIDTH-1:0] W_MR_EN = 10'h022;
  localparam logic [WORD_WIDTH-1:0] W_MR_VAL0 = 10'h024;
  localparam logic [WORD_WIDTH-1:0] W_MR_VAL1 = 10'h025;
  localparam logic [WORD_WIDTH-1:0] W_MR_VAL2 = 10'h026;
  localparam logic [WORD_WIDTH-1:0] W_MR_VAL3 = 10'h027;
  localparam logic [WORD_WIDTH-1:0] W_CE_COUNT = 10'h028;
  localparam logic [WORD_WIDTH-1:0] W_CE_ADDR = 10'h029;
  localparam logic [WORD_WIDTH-1:0] W_UE_COUNT = 10'h02A;
  localparam logic [WORD_WIDTH-1:0] W_UE_ADDR = 10'h02B;
  localparam logic [WORD_WIDTH-1:0] W_RMW_UE_COUNT = 10'h02C;
  localparam logic [WORD_WIDTH-1:0] W_RMW_UE_ADDR = 10'h02D;
  localparam logic [WORD_WIDTH-1:0] W_PAR_CA_COUNT = 10'h030;
  localparam logic [WORD_WIDTH-1:0] W_PAR_WD_COUNT = 10'h031;
  localparam logic [WORD_WIDTH-1:0] W_PAR_RD_COUNT = 10'h032;
  localparam logic [WORD_WIDTH-1:0] W_PAR_FIRST = 10'h033;
  localparam logic [WORD_WIDTH-1:0] W_PAR_STAMP = 10'h034;
  localparam logic [WORD_WIDTH-1:0] W_PHY_ERR = 10'h038;

  localparam logic [31:0] ID_VALUE = 32'h5448_0100;

  // reference timing set, in slots
  localparam thb_timing_t TIMING_RESET = '{
      rl: 8'd16,
      wl: 8'd6,
      trcd: 8'd12,
      trp: 8'd12,
      tras: 8'd28,
      trc: 8'd40,
      trrd: 8'd4,
      tfaw: 8'd20,
      tccd: 8'd2,
      twtr: 8'd6,
      trtw: 8'd14,
      twr: 8'd13,
      trtp: 8'd4,
      trrefd: 8'd7,
      txp: 8'd7,
      tcke: 8'd5,
      tmrd: 8'd8,
      trfc: 10'd298,
      trfcsb: 10'd136,
      txs: 10'd306,
      trefi: 16'd3315
  };

  localparam logic [4:0] ROW_BASE_RESET = 5'(LINE_BANK_BASE + BANK_BITS);

  // register state
  logic                                                 ready_ok;
  logic                                                 access;
  logic                                                 access_wait;
  logic                                                 complete;
  logic                                                 setup;
  logic        [       WORD_WIDTH-1:0]                  word_q;
  logic                                                 mapped_q;
  logic                                                 locked_q;
  logic                                                 pready_q;
  logic                                                 pslverr_q;
  logic        [   APB_DATA_WIDTH-1:0]                  prdata_q;
  logic        [   APB_DATA_WIDTH-1:0]                  read_value;
  logic                                                 mapped;
  logic                                                 locked;
  logic                                                 write;
  logic                                                 locked_write;
  logic                                                 irq_due;
  logic        [   APB_DATA_WIDTH-1:0]                  wdata;

  logic                                                 ctrl_enable;
  logic                                                 ctrl_ecc;
  logic                                                 ctrl_ref;
  logic                                                 ctrl_pd;
  logic                                                 ctrl_sr;
  logic                                                 ctrl_sr_request;
  logic                                                 init_started;
  logic                                                 init_start;
  thb_timing_t                                          timing;
  thb_map_t                                             map;
  logic        [                  1:0]                  page_raw;
  logic        [        AGE_WIDTH-1:0]                  age_cap;
  logic        [QUEUE_COUNT_WIDTH-1:0]                  wr_high;
  logic        [QUEUE_COUNT_WIDTH-1:0]                  wr_low;
  logic        [  WDB_COUNT_WIDTH-1:0]                  wdb_high;
  logic                                                 per_bank;
  logic        [                  3:0]                  postpone;
  logic        [                  3:0]                  pull_in;
  logic        [   NUM_TEMP_CODES-1:0][            2:0] rate_raw;
  logic        [    PD_IDLE_WIDTH-1:0]                  pd_idle;
  logic        [    SR_IDLE_WIDTH-1:0]                  sr_idle;
  logic        [ INIT_COUNT_WIDTH-1:0]                  reset_hold;
  logic        [ INIT_COUNT_WIDTH-1:0]                  power_up;
  logic        [           NUM_MR-1:0]                  mr_enable;
  logic        [           NUM_MR-1:0][MR_OP_WIDTH-1:0] mr_value;
  logic        [        IRQ_WIDTH-1:0]                  int_status;
  logic        [        IRQ_WIDTH-1:0]                  int_enable;
  logic        [        IRQ_WIDTH-1:0]                  int_event;
  logic                                                 init_event;

  // APB phases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_ok <= 1'b0;
    end else begin
      ready_ok <= 1'b1;
    end
  end

  assign access = apb_req.psel && apb_req.penable && ready_ok;
  assign setup  = apb_req.psel && !access;

  // address decode
  always_comb begin
    mapped = 1'b1;
    locked = 1'b0;
    if (apb_req.paddr[1:0] != 2'b00) begin
      mapped = 1'b0;
    end else begin
      case (apb_req.paddr[APB_ADDR_WIDTH-1:2])
        W_ID, W_CONFIG, W_CTRL, W_STATUS, W_INT_STATUS, W_INT_ENABLE: mapped = 1'b1;
        W_TIM0, W_TIM1, W_TIM2, W_TIM3, W_TIM4, W_TIM5, W_TIM6: locked = 1'b1;
        W_MAP0, W_MAP1, W_MAP2, W_MAP3: locked = 1'b1;
        W_SCHED0, W_SCHED1: mapped = 1'b1;
        W_REF_CTRL: locked = 1'b1;
        W_TEMP_RATE, W_PD_IDLE, W_SR_IDLE: mapped = 1'b1;
        W_INIT_RESET, W_INIT_DELAY, W_MR_EN: locked = 1'b1;
        W_MR_VAL0, W_MR_VAL1, W_MR_VAL2, W_MR_VAL3: locked = 1'b1;
        W_CE_COUNT, W_CE_ADDR, W_UE_COUNT, W_UE_ADDR, W_RMW_UE_COUNT, W_RMW_UE_ADDR: mapped = 1'b1;
        W_PAR_CA_COUNT, W_PAR_WD_COUNT, W_PAR_RD_COUNT, W_PAR_FIRST, W_PAR_STAMP: mapped = 1'b1;
        W_PHY_ERR: mapped = 1'b1;
        default: mapped = 1'b0;
      endcase
    end
  end

  // read data
  always_comb begin
    read_value = '0;
    case (word_q)
      W_ID: read_value = ID_VALUE;
      W_CONFIG: begin
        read_value[5:0]   = 6'(CFG.NUM_BANKS);
        read_value[14:8]  = 7'(CFG.QUEUE_DEPTH);
        read_value[19:16] = 4'(CFG.ROW_WIDTH);
        read_value[28:24] = 5'(CFG.AXI_ID_WIDTH);
      end
      W_CTRL: begin
        read_value[0] = ctrl_enable;
        read_value[2] = ctrl_ecc;
        read_value[3] = ctrl_ref;
        read_value[4] = ctrl_pd;
        read_value[5] = ctrl_sr;
        read_value[6] = ctrl_sr_request;
      end
      W_STATUS: begin
        read_value[0] = init_done;
        read_value[1] = ref_stat.shutdown;
        read_value[2] = ref_stat.shutdown_done;
        read_value[5:4] = ref_stat.power;
        read_value[12:8] = ref_stat.debt[0];
        read_value[20:16] = ref_stat.debt[1];
      end
      W_INT_STATUS: read_value[IRQ_WIDTH-1:0] = int_status;
      W_INT_ENABLE: read_value[IRQ_WIDTH-1:0] = int_enable;
      W_TIM0: read_value = {timing.trp, timing.trcd, timing.wl, timing.rl};
      W_TIM1: read_value = {timing.tfaw, timing.trrd, timing.trc, timing.tras};
      W_TIM2: read_value = {timing.twr, timing.trtw, timing.twtr, timing.tccd};
      W_TIM3: read_value = {timing.tcke, timing.txp, timing.trrefd, timing.trtp};
      W_TIM4: begin
        read_value[7:0]   = timing.tmrd;
        read_value[25:16] = timing.txs;
      end
      W_TIM5: begin
        read_value[9:0]   = timing.trfc;
        read_value[25:16] = timing.trfcsb;
      end
      W_TIM6: read_value[15:0] = timing.trefi;
      W_MAP0: begin
        read_value[4:0] = map.pc_bit;
        read_value[12:8] = map.row_base;
        read_value[16] = map.hash_en;
        read_value[23:20] = map.hash_base;
      end
      W_MAP1: begin
        for (int index = 0; index < LINE_COL_WIDTH; index++) begin
          read_value[8*index+:5] = map.col_bit[index];
        end
      end
      W_MAP2: begin
        for (int index = 0; index < 4; index++) begin
          read_value[8*index+:5] = map.bank_bit[index];
        end
      end
      W_MAP3: read_value[4:0] = map.bank_bit[4];
      W_SCHED0: begin
        read_value[1:0]   = page_raw;
        read_value[31:16] = age_cap;
      end
      W_SCHED1: begin
        read_value[6:0]   = wr_high;
        read_value[14:8]  = wr_low;
        read_value[21:16] = wdb_high;
      end
      W_REF_CTRL: begin
        read_value[0] = per_bank;
        read_value[11:8] = postpone;
        read_value[19:16] = pull_in;
      end
      W_TEMP_RATE: begin
        for (int code = 0; code < NUM_TEMP_CODES; code++) begin
          read_value[4*code+:3] = rate_raw[code];
        end
      end
      W_PD_IDLE: read_value[15:0] = pd_idle;
      W_SR_IDLE: read_value[23:0] = sr_idle;
      W_INIT_RESET: read_value[23:0] = reset_hold;
      W_INIT_DELAY: read_value[23:0] = power_up;
      W_MR_EN: read_value[15:0] = mr_enable;
      W_MR_VAL0, W_MR_VAL1, W_MR_VAL2, W_MR_VAL3: begin
        read_value = mr_value[4*word_q[1:0]+:4];
      end
      W_CE_COUNT: read_value[15:0] = err_log.ce_count;
      W_CE_ADDR: read_value[27:0] = err_log.ce_addr;
      W_UE_COUNT: read_value[15:0] = err_log.ue_count;
      W_UE_ADDR: read_value[27:0] = err_log.ue_addr;
      W_RMW_UE_COUNT: read_value[15:0] = err_log.rmw_ue_count;
      W_RMW_UE_ADDR: read_value[27:0] = err_log.rmw_ue_addr;
      W_PAR_CA_COUNT: read_value[15:0] = err_log.par_ca_count;
      W_PAR_WD_COUNT: read_value[15:0] = err_log.par_wd_count;
      W_PAR_RD_COUNT: read_value[15:0] = err_log.par_rd_count;
      W_PAR_FIRST: begin
        read_value[0]   = err_log.par_first_valid;
        read_value[5:4] = err_log.par_first_kind;
        read_value[9:8] = err_log.par_first_pc;
      end
      W_PAR_STAMP: read_value = err_log.par_first_stamp;
      W_PHY_ERR: begin
        read_value[15:0]  = err_log.phy_err_count;
        read_value[17:16] = err_log.phy_err_pc;
      end
      default: read_value = '0;
    endcase
    if (!mapped_q) begin
      read_value = '0;
    end
  end

  // decode in the setup phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q   <= '0;
      mapped_q <= 1'b0;
      locked_q <= 1'b0;
    end else if (setup) begin
      word_q   <= apb_req.paddr[APB_ADDR_WIDTH-1:2];
      mapped_q <= mapped || locked;
      locked_q <= locked;
    end
  end

  assign access_wait = access && !pready_q;
  assign complete = access && pready_q;

  // The response comes from flops after one wait state, so no input port reaches an output
  // port without a register in between.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= access_wait;
      pslverr_q <= access_wait && (!mapped_q || apb_req.pwrite && locked_q && ctrl_enable);
      prdata_q  <= (access_wait && !apb_req.pwrite) ? read_value : '0;
    end
  end

  assign apb_rsp.pready = pready_q;
  assign apb_rsp.pslverr = pslverr_q;
  assign apb_rsp.prdata = prdata_q;

  assign write = complete && apb_req.pwrite && !pslverr_q;
  assign locked_write = complete && apb_req.pwrite && locked_q && ctrl_enable;
  assign wdata = apb_req.pwdata;
  assign init_start = write && word_q == W_CTRL && wdata[1] && wdata[0] && !init_started;

  // writable registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable <= 1'b0;
      ctrl_ecc <= 1'b0;
      ctrl_ref <= 1'b1;
      ctrl_pd <= 1'b0;
      ctrl_sr <= 1'b0;
      ctrl_sr_request <= 1'b0;
      init_started <= 1'b0;
      int_enable <= '0;
      timing <= TIMING_RESET;
      map.pc_bit <= '0;
      map.row_base <= ROW_BASE_RESET;
      map.hash_en <= 1'b0;
      map.hash_base <= '0;
      for (int index = 0; index < LINE_COL_WIDTH; index++) begin
        map.col_bit[index] <= 5'(1 + index);
      end
      for (int index = 0; index < MAX_BANK_WIDTH; index++) begin
        map.bank_bit[index] <= 5'(LINE_BANK_BASE + index);
      end
      page_raw <= 2'(PAGE_OPEN);
      age_cap  <= AGE_WIDTH'(256);
      wr_high  <= QUEUE_COUNT_WIDTH'(12);
      wr_low   <= QUEUE_COUNT_WIDTH'(4);
      wdb_high <= WDB_COUNT_WIDTH'(24);
      per_bank <= 1'b0;
      postpone <= 4'd8;
      pull_in  <= 4'd4;
      for (int code = 0; code < NUM_TEMP_CODES; code++) begin
        rate_raw[code] <= 3'(RATE_NORMAL);
      end
      pd_idle <= PD_IDLE_WIDTH'(64);
      sr_idle <= SR_IDLE_WIDTH'(4096);
      reset_hold <= INIT_COUNT_WIDTH'(85000);
      power_up <= INIT_COUNT_WIDTH'(212500);
      mr_enable <= '0;
      mr_value <= '0;
    end else begin
      if (init_start) begin
        init_started <= 1'b1;
      end
      if (write) begin
        case (word_q)
          W_CTRL: begin
            ctrl_enable <= wdata[0];
            if (!ctrl_enable) begin
              ctrl_ecc <= wdata[2];
            end
            ctrl_ref <= wdata[3];
            ctrl_pd <= wdata[4];
            ctrl_sr <= wdata[5];
            ctrl_sr_request <= wdata[6];
          end
          W_INT_ENABLE: int_enable <= wdata[IRQ_WIDTH-1:0];
          W_TIM0: {timing.trp, timing.trcd, timing.wl, timing.rl} <= wdata;
          W_TIM1: {timing.tfaw, timing.trrd, timing.trc, timing.tras} <= wdata;
          W_TIM2: {timing.twr, timing.trtw, timing.twtr, timing.tccd} <= wdata;
          W_TIM3: {timing.tcke, timing.txp, timing.trrefd, timing.trtp} <= wdata;
          W_TIM4: begin
            timing.tmrd <= wdata[7:0];
            timing.txs  <= wdata[25:16];
          end
          W_TIM5: begin
            timing.trfc   <= wdata[9:0];
            timing.trfcsb <= wdata[25:16];
          end
          W_TIM6: timing.trefi <= wdata[15:0];
          W_MAP0: begin
            map.pc_bit <= wdata[4:0];
            map.row_base <= wdata[12:8];
            map.hash_en <= wdata[16];
            map.hash_base <= wdata[23:20];
          end
          W_MAP1: begin
            for (int index = 0; index < LINE_COL_WIDTH; index++) begin
              map.col_bit[index] <= wdata[8*index+:5];
            end
          end
          W_MAP2: begin
            for (int index = 0; index < 4; index++) begin
              map.bank_bit[index] <= wdata[8*index+:5];
            end
          end
          W_MAP3: map.bank_bit[4] <= wdata[4:0];
          W_SCHED0: begin
            page_raw <= wdata[1:0];
            age_cap  <= wdata[31:16];
          end
          W_SCHED1: begin
            wr_high  <= wdata[6:0];
            wr_low   <= wdata[14:8];
            wdb_high <= wdata[21:16];
          end
          W_REF_CTRL: begin
            per_bank <= wdata[0];
            postpone <= wdata[11:8];
            pull_in  <= wdata[19:16];
          end
          W_TEMP_RATE: begin
            for (int code = 0; code < NUM_TEMP_CODES; code++) begin
              rate_raw[code] <= wdata[4*code+:3];
            end
          end
          W_PD_IDLE: pd_idle <= wdata[15:0];
          W_SR_IDLE: sr_idle <= wdata[23:0];
          W_INIT_RESET: reset_hold <= wdata[23:0];
          W_INIT_DELAY: power_up <= wdata[23:0];
          W_MR_EN: mr_enable <= wdata[15:0];
          W_MR_VAL0, W_MR_VAL1, W_MR_VAL2, W_MR_VAL3: begin
            mr_value[4*word_q[1:0]+:4] <= wdata;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // interrupts
  always_comb begin
    int_event = ecc_irq | ref_irq;
    int_event[0] = int_event[0] | init_event;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status <= '0;
      irq <= 1'b0;
    end else begin
      if (write && word_q == W_INT_STATUS) begin
        int_status <= (int_status & ~wdata[IRQ_WIDTH-1:0]) | int_event;
      end else begin
        int_status <= int_status | int_event;
      end
      irq <= irq_due;
    end
  end

  // configuration out
  always_comb begin
    rcfg = '0;
    rcfg.enable = ctrl_enable;
    rcfg.ecc_enable = ctrl_ecc;
    rcfg.timing = timing;
    rcfg.map = map;
    rcfg.sched.page = (page_raw == 2'd3) ? PAGE_OPEN : thb_page_e'(page_raw);
    rcfg.sched.age_cap = age_cap;
    rcfg.sched.wr_high = wr_high;
    rcfg.sched.wr_low = wr_low;
    rcfg.sched.wdb_high = wdb_high;
    rcfg.refresh.enable = ctrl_ref;
    rcfg.refresh.per_bank = per_bank;
    rcfg.refresh.postpone = postpone;
    rcfg.refresh.pull_in = pull_in;
    for (int code = 0; code < NUM_TEMP_CODES; code++) begin
      rcfg.refresh.temp_rate[code] = (rate_raw[code] > 3'(RATE_QUAD)) ? RATE_NORMAL :
          thb_rate_e'(rate_raw[code]);
    end
    rcfg.power.pd_enable = ctrl_pd;
    rcfg.power.pd_idle = pd_idle;
    rcfg.power.sr_enable = ctrl_sr;
    rcfg.power.sr_idle = sr_idle;
    rcfg.power.sr_request = ctrl_sr_request;
  end

  // init sequence
  thb_init_seq #(
      .COUNT_WIDTH(INIT_COUNT_WIDTH)
  ) u_init (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (init_start),
      .shutdown      (ref_stat.shutdown),
      .reset_hold    (reset_hold),
      .power_up      (power_up),
      .txp           (timing.txp),
      .mr_enable     (mr_enable),
      .mr_value      (mr_value),
      .phy_ready     (phy_ready),
      .dram_rst_n    (dram_rst_n),
      .init_cke      (init_cke),
      .init_row      (init_row),
      .init_col      (init_col),
      .init_row_issue(init_row_issue),
      .init_col_issue(init_col_issue),
      .init_done     (init_done),
      .done_event    (init_event)
  );

  assign irq_due = |(int_status & int_enable);

  no_ready_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !apb_rsp.pready);

  access_held_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n) access_wait |=> complete);

  request_stable_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n) access_wait |=> $stable(apb_req));

  ready_for_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) apb_rsp.pready |=> !apb_rsp.pready);

  response_only_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !apb_rsp.pready |-> !apb_rsp.pslverr && apb_rsp.prdata == '0);

  locked_write_ignored :
  assert property (@(posedge clk) disable iff (!rst_n) locked_write |=> $stable({timing, map}));

  irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq_due |=> irq);

  irq_clears :
  assert property (@(posedge clk) disable iff (!rst_n) !irq_due |=> !irq);

endmodule
