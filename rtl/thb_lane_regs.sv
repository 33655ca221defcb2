module thb_lane_regs
  import thb_lane_pkg::*;
#(
    parameter thb_lane_cfg_t CFG = THB_LANE_CFG_DEFAULT,
    parameter type apb_req_t = thb_lane_apb_req_t,
    parameter type apb_rsp_t = thb_lane_apb_rsp_t
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // PSTRB and PPROT are ignored, every write writes the whole register
    input  apb_req_t                                        apb_req,
    // verilator lint_on UNUSEDSIGNAL
    output apb_rsp_t                                        apb_rsp,
    output thb_lane_rcfg_t                                  rcfg,
    output thb_lane_cmd_t                                   cmd,
    input  thb_lane_status_t                                status,
    input  logic                                            command_done,
    input  thb_lane_err_t         [       MAX_CHANNELS-1:0] err_set,
    input  logic                  [       MAX_CHANNELS-1:0] training_active,
    output logic                  [      CHANNEL_WIDTH-1:0] group_channel,
    output logic                  [        GROUP_WIDTH-1:0] group_index,
    input  thb_lane_group_state_t                           group_state,
    input  logic                  [         CODE_WIDTH-1:0] group_code,
    output logic                                            lane_read,
    output logic                  [      CHANNEL_WIDTH-1:0] lane_channel,
    output logic                  [         LANE_WIDTH-1:0] lane_index,
    input  logic                                            read_valid,
    input  thb_lane_result_t                                read_result,
    output logic                                            window_write,
    output logic                  [ WINDOW_INDEX_WIDTH-1:0] window_index,
    output logic                  [LANE_APB_DATA_WIDTH-1:0] window_wdata,
    input  logic                  [LANE_APB_DATA_WIDTH-1:0] window_rdata,
    output logic                                            irq
);

  localparam int unsigned WORD_WIDTH = LANE_APB_ADDR_WIDTH - 2;
  localparam int unsigned DATA_WIDTH = LANE_APB_DATA_WIDTH;
  localparam int unsigned NC = CFG.NUM_CHANNELS;
  localparam int unsigned INT_WIDTH = 2 + ERR_WIDTH;
  localparam thb_lane_map_t MAP = lane_map(CFG.LANE_MAP);
  localparam logic [MAX_CHANNELS-1:0] PRESENT = MAX_CHANNELS'((1 << NC) - 1);
  localparam logic [WDR_LEN_WIDTH-1:0] MAX_LENGTH = WDR_LEN_WIDTH'(CFG.MAX_WDR_BITS);

  // word addresses
  localparam logic [WORD_WIDTH-1:0] W_ID = 10'h000;
  localparam logic [WORD_WIDTH-1:0] W_CONFIG = 10'h001;
  localparam logic [WORD_WIDTH-1:0] W_CMD = 10'h002;
  localparam logic [WORD_WIDTH-1:0] W_STATUS = 10'h003;
  localparam logic [WORD_WIDTH-1:0] W_INT_STATUS = 10'h004;
  localparam logic [WORD_WIDTH-1:0] W_INT_ENABLE = 10'h005;
  localparam logic [WORD_WIDTH-1:0] W_ARM = 10'h006;
  localparam logic [WORD_WIDTH-1:0] W_ERR_CAUSE0 = 10'h008;
  localparam logic [WORD_WIDTH-1:0] W_ERR_CAUSE7 = 10'h00F;
  localparam logic [WORD_WIDTH-1:0] W_WRCK_HALF = 10'h010;
  localparam logic [WORD_WIDTH-1:0] W_CHAN_MASK = 10'h011;
  localparam logic [WORD_WIDTH-1:0] W_WIR_CFG = 10'h012;
  localparam logic [WORD_WIDTH-1:0] W_OPC_BYPASS = 10'h013;
  localparam logic [WORD_WIDTH-1:0] W_OPC_BND_CAPTURE = 10'h014;
  localparam logic [WORD_WIDTH-1:0] W_OPC_BND_DRIVE = 10'h015;
  localparam logic [WORD_WIDTH-1:0] W_OPC_SOFT_REPAIR = 10'h016;
  localparam logic [WORD_WIDTH-1:0] W_OPC_HARD_REPAIR = 10'h017;
  localparam logic [WORD_WIDTH-1:0] W_OPC_READ_PATTERN = 10'h018;
  localparam logic [WORD_WIDTH-1:0] W_OPC_STICKY = 10'h019;
  localparam logic [WORD_WIDTH-1:0] W_LEN_BND = 10'h01A;
  localparam logic [WORD_WIDTH-1:0] W_LEN_REPAIR = 10'h01B;
  localparam logic [WORD_WIDTH-1:0] W_LEN_SEED = 10'h01C;
  localparam logic [WORD_WIDTH-1:0] W_LEN_STICKY = 10'h01D;
  localparam logic [WORD_WIDTH-1:0] W_READ_SEED = 10'h01E;
  localparam logic [WORD_WIDTH-1:0] W_HR_WAIT = 10'h01F;
  localparam logic [WORD_WIDTH-1:0] W_TRAIN_CFG = 10'h020;
  localparam logic [WORD_WIDTH-1:0] W_CHECK_COUNT = 10'h021;
  localparam logic [WORD_WIDTH-1:0] W_ACK_WDOG = 10'h022;
  localparam logic [WORD_WIDTH-1:0] W_CHECK_WDOG = 10'h023;
  localparam logic [WORD_WIDTH-1:0] W_RAW_OPC = 10'h024;
  localparam logic [WORD_WIDTH-1:0] W_RAW_CTRL = 10'h025;
  localparam logic [WORD_WIDTH-1:0] W_SCAN_INDEX = 10'h026;
  localparam logic [WORD_WIDTH-1:0] W_SCAN_DATA = 10'h027;
  localparam logic [WORD_WIDTH-1:0] W_GROUP_SEL = 10'h028;
  localparam logic [WORD_WIDTH-1:0] W_GROUP_RESULT = 10'h029;
  localparam logic [WORD_WIDTH-1:0] W_LANE_SEL = 10'h02A;
  localparam logic [WORD_WIDTH-1:0] W_LANE_RESULT0 = 10'h02B;
  localparam logic [WORD_WIDTH-1:0] W_LANE_RESULT1 = 10'h02C;
  localparam logic [WORD_WIDTH-1:0] W_LANE_RESULT2 = 10'h02D;

  // APB state
  logic                                      ready_ok;
  logic                                      access;
  logic                                      access_wait;
  logic                                      complete;
  logic                                      setup;
  logic             [        WORD_WIDTH-1:0] word_q;
  logic                                      mapped_q;
  logic                                      locked_q;
  logic                                      idle_only_q;
  logic                                      mapped;
  logic                                      locked;
  logic                                      idle_only;
  logic                                      pready_q;
  logic                                      pslverr_q;
  logic             [        DATA_WIDTH-1:0] prdata_q;
  logic             [        DATA_WIDTH-1:0] read_value;
  logic                                      write;
  logic                                      any_write;
  logic             [        DATA_WIDTH-1:0] wdata;

  // commands
  thb_lane_cmd_e                             cmd_code;
  logic             [                   2:0] cmd_step;
  logic             [     CHANNEL_WIDTH-1:0] cmd_channel;
  logic                                      cmd_refused;
  logic                                      refused_q;
  logic                                      cmd_start;
  thb_lane_cmd_e                             last_code;
  logic             [                   2:0] last_step;
  logic             [     CHANNEL_WIDTH-1:0] last_channel;
  logic                                      armed;

  // registers
  thb_lane_rcfg_t                            config_q;
  logic             [         INT_WIDTH-1:0] int_status;
  logic             [         INT_WIDTH-1:0] int_enable;
  logic             [         INT_WIDTH-1:0] int_event;
  thb_lane_err_t    [      MAX_CHANNELS-1:0] err_cause;
  thb_lane_err_t                             err_any;
  logic             [WINDOW_INDEX_WIDTH-1:0] scan_index;
  logic             [     CHANNEL_WIDTH-1:0] group_channel_q;
  logic             [       GROUP_WIDTH-1:0] group_index_q;
  logic             [     CHANNEL_WIDTH-1:0] lane_channel_q;
  logic             [        LANE_WIDTH-1:0] lane_index_q;
  // verilator lint_off UNUSEDSIGNAL
  // the walker's open run is not shown
  thb_lane_result_t                          lane_window;
  // verilator lint_on UNUSEDSIGNAL
  logic                                      lane_in_range;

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
    idle_only = 1'b0;
    if (apb_req.paddr[1:0] != 2'b00) begin
      mapped = 1'b0;
    end else begin
      case (apb_req.paddr[LANE_APB_ADDR_WIDTH-1:2])
        W_ID, W_CONFIG, W_CMD, W_STATUS, W_INT_STATUS, W_INT_ENABLE, W_ARM: mapped = 1'b1;
        W_WRCK_HALF, W_CHAN_MASK, W_WIR_CFG: locked = 1'b1;
        W_OPC_BYPASS, W_OPC_BND_CAPTURE, W_OPC_BND_DRIVE, W_OPC_SOFT_REPAIR: locked = 1'b1;
        W_OPC_HARD_REPAIR, W_OPC_READ_PATTERN, W_OPC_STICKY: locked = 1'b1;
        W_LEN_BND, W_LEN_REPAIR, W_LEN_SEED, W_LEN_STICKY, W_READ_SEED, W_HR_WAIT: locked = 1'b1;
        W_TRAIN_CFG, W_CHECK_COUNT, W_ACK_WDOG, W_CHECK_WDOG, W_RAW_OPC, W_RAW_CTRL: locked = 1'b1;
        W_SCAN_INDEX, W_GROUP_SEL, W_GROUP_RESULT: mapped = 1'b1;
        W_LANE_RESULT0, W_LANE_RESULT1, W_LANE_RESULT2: mapped = 1'b1;
        W_SCAN_DATA: idle_only = 1'b1;
        W_LANE_SEL: idle_only = apb_req.pwrite;
        default: begin
          mapped = apb_req.paddr[LANE_APB_ADDR_WIDTH-1:2] >= W_ERR_CAUSE0
              && apb_req.paddr[LANE_APB_ADDR_WIDTH-1:2] <= W_ERR_CAUSE7;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
      mapped_q <= 1'b0;
      locked_q <= 1'b0;
      idle_only_q <= 1'b0;
    end else if (setup) begin
      word_q <= apb_req.paddr[LANE_APB_ADDR_WIDTH-1:2];
      mapped_q <= mapped || locked || idle_only;
      locked_q <= locked;
      idle_only_q <= idle_only;
    end
  end

  // command decode, judged in the first access cycle
  assign wdata = apb_req.pwdata;
  assign cmd_code = thb_lane_cmd_e'(wdata[3:0]);
  assign cmd_step = wdata[6:4];
  assign cmd_channel = wdata[10:8];

  always_comb begin
    cmd_refused = 1'b0;
    if (apb_req.pwrite && word_q == W_CMD && cmd_code != CMD_NONE) begin
      if (wdata[3:0] > 4'(CMD_ABORT)) begin
        cmd_refused = 1'b1;
      end else if (status.busy && cmd_code != CMD_ABORT) begin
        cmd_refused = 1'b1;
      end else if (cmd_code == CMD_HARD_REPAIR && !armed) begin
        cmd_refused = 1'b1;
      end else if (cmd_code == CMD_STEP && cmd_step > 3'(STEP_TRAIN_WRITE)) begin
        cmd_refused = 1'b1;
      end else if ((cmd_code == CMD_STEP || cmd_code == CMD_HARD_REPAIR)
          && 32'(cmd_channel) >= NC) begin
        cmd_refused = 1'b1;
      end
    end
  end

  // The response comes from flops after one wait state.
  assign access_wait = access && !pready_q;
  assign complete = access && pready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
      refused_q <= 1'b0;
    end else begin
      pready_q <= access_wait;
      pslverr_q <= access_wait && (!mapped_q || apb_req.pwrite && locked_q && status.busy
          || idle_only_q && status.busy || cmd_refused);
      prdata_q <= (access_wait && !apb_req.pwrite && mapped_q && !(idle_only_q && status.busy))
          ? read_value : '0;
      refused_q <= access_wait && cmd_refused;
    end
  end

  assign apb_rsp.pready = pready_q;
  assign apb_rsp.pslverr = pslverr_q;
  assign apb_rsp.prdata = prdata_q;

  assign any_write = complete && apb_req.pwrite;
  assign write = any_write && !pslverr_q;
  assign cmd_start = write && word_q == W_CMD && cmd_code != CMD_NONE
      && !(cmd_code == CMD_ABORT && !status.busy);

  // read data
  always_comb begin
    read_value = '0;
    case (word_q)
      W_ID:               read_value = LANE_ID_VALUE;
      W_CONFIG: begin
        read_value[3:0]   = 4'(NC);
        read_value[7:4]   = 4'(CFG.TAP_WIDTH);
        read_value[8]     = CFG.LANE_MAP == MAP_TEST;
        read_value[27:16] = 12'(CFG.MAX_WDR_BITS);
      end
      W_CMD: begin
        read_value[3:0]  = last_code;
        read_value[6:4]  = last_step;
        read_value[10:8] = last_channel;
      end
      W_STATUS: begin
        read_value[0]     = status.busy;
        read_value[1]     = status.init;
        read_value[2]     = armed;
        read_value[3]     = status.hr_program;
        read_value[4]     = status.aborting;
        read_value[5]     = status.aborted;
        read_value[10:8]  = status.channel;
        read_value[14:12] = status.step;
        read_value[23:16] = status.done_mask;
        read_value[31:24] = training_active & PRESENT;
      end
      W_INT_STATUS:       read_value[INT_WIDTH-1:0] = int_status;
      W_INT_ENABLE:       read_value[INT_WIDTH-1:0] = int_enable;
      W_WRCK_HALF:        read_value[HALF_WIDTH-1:0] = config_q.wrck_half;
      W_CHAN_MASK:        read_value[MAX_CHANNELS-1:0] = config_q.channel_mask;
      W_WIR_CFG: begin
        read_value[5:0]   = config_q.wir_length;
        read_value[12:8]  = config_q.wir_channel_pos;
        read_value[18:16] = config_q.wir_channel_width;
      end
      W_OPC_BYPASS:       read_value = config_q.opc_bypass;
      W_OPC_BND_CAPTURE:  read_value = config_q.opc_bnd_capture;
      W_OPC_BND_DRIVE:    read_value = config_q.opc_bnd_drive;
      W_OPC_SOFT_REPAIR:  read_value = config_q.opc_soft_repair;
      W_OPC_HARD_REPAIR:  read_value = config_q.opc_hard_repair;
      W_OPC_READ_PATTERN: read_value = config_q.opc_read_pattern;
      W_OPC_STICKY:       read_value = config_q.opc_sticky;
      W_LEN_BND:          read_value[WDR_LEN_WIDTH-1:0] = config_q.len_bnd;
      W_LEN_REPAIR:       read_value[WDR_LEN_WIDTH-1:0] = config_q.len_repair;
      W_LEN_SEED:         read_value[WDR_LEN_WIDTH-1:0] = config_q.len_seed;
      W_LEN_STICKY:       read_value[WDR_LEN_WIDTH-1:0] = config_q.len_sticky;
      W_READ_SEED:        read_value = config_q.read_seed;
      W_HR_WAIT:          read_value[WAIT_WIDTH-1:0] = config_q.hr_wait;
      W_TRAIN_CFG: begin
        read_value[7:0]  = config_q.tap_step;
        read_value[16:8] = config_q.min_eye;
        read_value[24]   = config_q.repair_once;
      end
      W_CHECK_COUNT:      read_value[CHECK_COUNT_WIDTH-1:0] = config_q.check_count;
      W_ACK_WDOG:         read_value[ACK_WDOG_WIDTH-1:0] = config_q.ack_wdog;
      W_CHECK_WDOG:       read_value[CHECK_WDOG_WIDTH-1:0] = config_q.check_wdog;
      W_RAW_OPC:          read_value = config_q.raw_opcode;
      W_RAW_CTRL: begin
        read_value[11:0]  = config_q.raw_length;
        read_value[16]    = config_q.raw_capture;
        read_value[17]    = config_q.raw_update;
        read_value[26:24] = config_q.raw_channel;
      end
      W_SCAN_INDEX:       read_value[WINDOW_INDEX_WIDTH-1:0] = scan_index;
      W_SCAN_DATA:        read_value = window_rdata;
      W_GROUP_SEL: begin
        read_value[2:0]  = group_channel_q;
        read_value[12:8] = group_index_q;
      end
      W_GROUP_RESULT: begin
        read_value[1:0]   = group_state.outcome;
        read_value[7:4]   = group_code;
        read_value[11:8]  = group_state.hard_code;
        read_value[15:12] = group_state.soft_code;
        read_value[17:16] = group_state.fail_count;
        read_value[20]    = group_state.no_spare;
        read_value[27:24] = group_state.candidate;
      end
      W_LANE_SEL: begin
        read_value[2:0]  = lane_channel_q;
        read_value[15:8] = lane_index_q;
      end
      W_LANE_RESULT0: begin
        read_value[0]     = lane_window.fail_to;
        read_value[1]     = lane_window.fail_from;
        read_value[2]     = lane_window.train_fail_read;
        read_value[3]     = lane_window.train_fail_write;
        read_value[15:8]  = lane_window.tap_read;
        read_value[23:16] = lane_window.tap_write;
      end
      W_LANE_RESULT1: begin
        read_value[7:0]   = lane_window.eye_start_read;
        read_value[24:16] = lane_window.eye_length_read;
      end
      W_LANE_RESULT2: begin
        read_value[7:0]   = lane_window.eye_start_write;
        read_value[24:16] = lane_window.eye_length_write;
      end
      default: begin
        for (int channel = 0; channel < NC; channel++) begin
          if (word_q == W_ERR_CAUSE0 + WORD_WIDTH'(channel)) begin
            read_value[INT_WIDTH-1:2] = err_cause[channel];
          end
        end
      end
    endcase
  end

  // command out and arm key
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd <= '0;
      last_code <= CMD_NONE;
      last_step <= '0;
      last_channel <= '0;
      armed <= 1'b0;
    end else begin
      cmd.valid <= cmd_start;
      if (cmd_start) begin
        cmd.cmd <= cmd_code;
        cmd.step <= thb_lane_step_e'(cmd_step);
        cmd.channel <= cmd_channel;
        last_code <= cmd_code;
        last_step <= cmd_step;
        last_channel <= cmd_channel;
      end
      if (any_write) begin
        armed <= write && word_q == W_ARM && wdata == LANE_ARM_KEY;
      end
    end
  end

  // configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_q <= '0;
      config_q.wrck_half <= HALF_WIDTH'(8);
      config_q.channel_mask <= PRESENT;
      config_q.wir_length <= WIR_LEN_WIDTH'(8);
      config_q.wir_channel_pos <= WIR_POS_WIDTH'(5);
      config_q.wir_channel_width <= WIR_CH_WIDTH'(3);
      config_q.len_bnd <= MAP.bnd_length;
      config_q.len_repair <= MAP.repair_length;
      config_q.len_seed <= WDR_LEN_WIDTH'(SEED_WIDTH);
      config_q.len_sticky <= MAP.sticky_length;
      config_q.hr_wait <= WAIT_WIDTH'(4096);
      config_q.tap_step <= MAX_TAP_WIDTH'(1);
      config_q.min_eye <= (MAX_TAP_WIDTH + 1)'(8);
      config_q.check_count <= CHECK_COUNT_WIDTH'(64);
      config_q.ack_wdog <= ACK_WDOG_WIDTH'(4096);
      config_q.check_wdog <= CHECK_WDOG_WIDTH'(65536);
      config_q.raw_length <= WDR_LEN_WIDTH'(32);
    end else if (write) begin
      case (word_q)
        W_WRCK_HALF: config_q.wrck_half <= clamp_half(wdata[HALF_WIDTH-1:0]);
        W_CHAN_MASK: config_q.channel_mask <= wdata[MAX_CHANNELS-1:0] & PRESENT;
        W_WIR_CFG: begin
          config_q.wir_length <= clamp_wir(wdata[5:0]);
          config_q.wir_channel_pos <= wdata[12:8];
          config_q.wir_channel_width <= (wdata[18:16] > 3'd3) ? 3'd3 : wdata[18:16];
        end
        W_OPC_BYPASS: config_q.opc_bypass <= wdata;
        W_OPC_BND_CAPTURE: config_q.opc_bnd_capture <= wdata;
        W_OPC_BND_DRIVE: config_q.opc_bnd_drive <= wdata;
        W_OPC_SOFT_REPAIR: config_q.opc_soft_repair <= wdata;
        W_OPC_HARD_REPAIR: config_q.opc_hard_repair <= wdata;
        W_OPC_READ_PATTERN: config_q.opc_read_pattern <= wdata;
        W_OPC_STICKY: config_q.opc_sticky <= wdata;
        W_LEN_BND: config_q.len_bnd <= clamp_length(wdata[WDR_LEN_WIDTH-1:0]);
        W_LEN_REPAIR: config_q.len_repair <= clamp_length(wdata[WDR_LEN_WIDTH-1:0]);
        W_LEN_SEED: config_q.len_seed <= clamp_length(wdata[WDR_LEN_WIDTH-1:0]);
        W_LEN_STICKY: config_q.len_sticky <= clamp_length(wdata[WDR_LEN_WIDTH-1:0]);
        W_READ_SEED: config_q.read_seed <= wdata;
        W_HR_WAIT: config_q.hr_wait <= at_least_one_wait(wdata[WAIT_WIDTH-1:0]);
        W_TRAIN_CFG: begin
          config_q.tap_step <= (wdata[7:0] == '0) ? MAX_TAP_WIDTH'(1) : wdata[7:0];
          config_q.min_eye <= wdata[16:8];
          config_q.repair_once <= wdata[24];
        end
        W_CHECK_COUNT: begin
          config_q.check_count <= (wdata[CHECK_COUNT_WIDTH-1:0] == '0) ?
              CHECK_COUNT_WIDTH'(1) : wdata[CHECK_COUNT_WIDTH-1:0];
        end
        W_ACK_WDOG: begin
          config_q.ack_wdog <= (wdata[ACK_WDOG_WIDTH-1:0] == '0) ?
              ACK_WDOG_WIDTH'(1) : wdata[ACK_WDOG_WIDTH-1:0];
        end
        W_CHECK_WDOG: begin
          config_q.check_wdog <= (wdata[CHECK_WDOG_WIDTH-1:0] == '0) ?
              CHECK_WDOG_WIDTH'(1) : wdata[CHECK_WDOG_WIDTH-1:0];
        end
        W_RAW_OPC: config_q.raw_opcode <= wdata;
        W_RAW_CTRL: begin
          config_q.raw_length  <= clamp_length(wdata[WDR_LEN_WIDTH-1:0]);
          config_q.raw_capture <= wdata[16];
          config_q.raw_update  <= wdata[17];
          config_q.raw_channel <= wdata[26:24];
        end
        default: begin
        end
      endcase
    end
  end

  assign rcfg = config_q;

  function automatic logic [HALF_WIDTH-1:0] clamp_half(logic [HALF_WIDTH-1:0] value);
    return (value < HALF_WIDTH'(MIN_WRCK_HALF)) ? HALF_WIDTH'(MIN_WRCK_HALF) : value;
  endfunction

  function automatic logic [WIR_LEN_WIDTH-1:0] clamp_wir(logic [WIR_LEN_WIDTH-1:0] value);
    if (value == '0) begin
      return WIR_LEN_WIDTH'(1);
    end
    return (value > WIR_LEN_WIDTH'(WIR_MAX_BITS)) ? WIR_LEN_WIDTH'(WIR_MAX_BITS) : value;
  endfunction

  function automatic logic [WDR_LEN_WIDTH-1:0] clamp_length(logic [WDR_LEN_WIDTH-1:0] value);
    if (value == '0) begin
      return WDR_LEN_WIDTH'(1);
    end
    return (value > MAX_LENGTH) ? MAX_LENGTH : value;
  endfunction

  function automatic logic [WAIT_WIDTH-1:0] at_least_one_wait(logic [WAIT_WIDTH-1:0] value);
    return (value == '0) ? WAIT_WIDTH'(1) : value;
  endfunction

  // windows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_index <= '0;
      group_channel_q <= '0;
      group_index_q <= '0;
      lane_channel_q <= '0;
      lane_index_q <= '0;
    end else if (write) begin
      case (word_q)
        W_SCAN_INDEX: scan_index <= wdata[WINDOW_INDEX_WIDTH-1:0];
        W_GROUP_SEL: begin
          group_channel_q <= wdata[2:0];
          group_index_q   <= wdata[12:8];
        end
        W_LANE_SEL: begin
          lane_channel_q <= wdata[2:0];
          lane_index_q   <= wdata[15:8];
        end
        default: begin
        end
      endcase
    end
  end

  assign group_channel = group_channel_q;
  assign group_index = group_index_q;
  assign window_index = scan_index;
  assign window_wdata = wdata;
  assign window_write = write && word_q == W_SCAN_DATA;

  // The RAM is read in the cycle that ends the LANE_SEL write, straight from PWDATA, so the window
  // is loaded before the next transfer can read it. Lanes out of the map read zero.
  assign lane_in_range = 32'(wdata[2:0]) < NC && 32'(wdata[15:8]) < 32'(MAP.num_lanes);
  assign lane_read = write && word_q == W_LANE_SEL && lane_in_range;
  assign lane_channel = wdata[2:0];
  assign lane_index = wdata[15:8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_window <= '0;
    end else if (write && word_q == W_LANE_SEL && !lane_in_range) begin
      lane_window <= '0;
    end else if (read_valid) begin
      lane_window <= read_result;
    end
  end

  // error causes and interrupt
  always_comb begin
    err_any = '0;
    for (int channel = 0; channel < NC; channel++) begin
      err_any = err_any | err_set[channel];
    end
    int_event = {err_any, refused_q, command_done};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status <= '0;
      int_enable <= '0;
      err_cause <= '0;
      irq <= 1'b0;
    end else begin
      if (write && word_q == W_INT_STATUS) begin
        int_status <= (int_status & ~wdata[INT_WIDTH-1:0]) | int_event;
      end else begin
        int_status <= int_status | int_event;
      end
      if (write && word_q == W_INT_ENABLE) begin
        int_enable <= wdata[INT_WIDTH-1:0];
      end
      for (int channel = 0; channel < NC; channel++) begin
        if (write && word_q == W_ERR_CAUSE0 + WORD_WIDTH'(channel)) begin
          err_cause[channel] <= (err_cause[channel] & ~wdata[INT_WIDTH-1:2]) | err_set[channel];
        end else begin
          err_cause[channel] <= err_cause[channel] | err_set[channel];
        end
      end
      irq <= |(int_status & int_enable);
    end
  end

  // APB protocol
  pready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) apb_rsp.pready |=> !apb_rsp.pready);

  response_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_rsp.pready |-> apb_req.psel && apb_req.penable);

  error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_rsp.pslverr |-> apb_rsp.pready);

  command_when_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) cmd.valid |-> cmd.cmd == CMD_ABORT || $past(
      !status.busy, 2
  ));

  hard_repair_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd.valid && cmd.cmd == CMD_HARD_REPAIR |-> $past(
      armed, 2
  ));

endmodule
