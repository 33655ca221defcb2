module thb_lane_top
  import thb_lane_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = THB_LANE_CFG_DEFAULT.NUM_CHANNELS,
    parameter int unsigned MAX_WDR_BITS = THB_LANE_CFG_DEFAULT.MAX_WDR_BITS,
    parameter int unsigned TAP_WIDTH = THB_LANE_CFG_DEFAULT.TAP_WIDTH,
    parameter int unsigned LANE_MAP = int'(THB_LANE_CFG_DEFAULT.LANE_MAP),
    localparam thb_lane_cfg_t CFG = '{
        NUM_CHANNELS: NUM_CHANNELS,
        MAX_WDR_BITS: MAX_WDR_BITS,
        TAP_WIDTH: TAP_WIDTH,
        LANE_MAP: thb_lane_map_sel_e'(LANE_MAP)
    },
    parameter type apb_req_t = thb_lane_apb_req_t,
    parameter type apb_rsp_t = thb_lane_apb_rsp_t,
    parameter type phy_req_t = thb_lane_phy_req_t,
    parameter type phy_rsp_t = thb_lane_phy_rsp_t
) (
    input  logic                             clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions read the reset in their disable clause, never as data
    input  logic                             rst_n,
    // verilator lint_on SYNCASYNCNET
    input  apb_req_t                         apb_req,
    output apb_rsp_t                         apb_rsp,
    output thb_lane_wsp_t                    wsp,
    input  logic                             wso,
    output phy_req_t      [NUM_CHANNELS-1:0] phy_req,
    input  phy_rsp_t      [NUM_CHANNELS-1:0] phy_rsp,
    output logic                             irq
);

  localparam int unsigned NC = CFG.NUM_CHANNELS;
  localparam int unsigned WDR_BITS = CFG.MAX_WDR_BITS;

  // configuration, commands and status
  thb_lane_rcfg_t rcfg;
  thb_lane_cmd_t cmd;
  thb_lane_status_t status;
  logic command_done;
  thb_lane_err_t [MAX_CHANNELS-1:0] err_set;
  logic [CHANNEL_WIDTH-1:0] channel;
  logic abort;

  // scan engine and buffer
  thb_lane_scan_req_t scan_req;
  thb_lane_scan_rsp_t scan_rsp;
  thb_lane_scan_req_t ict_scan_req;
  thb_lane_scan_req_t repair_scan_req;
  thb_lane_scan_req_t train_scan_req;
  logic wrck_run;
  logic scan_idle;
  logic buffer_start;
  logic [WDR_LEN_WIDTH-1:0] buffer_length;
  logic buffer_shift;
  logic buffer_shift_in;
  logic buffer_first;
  logic [LOADERS-1:0] buffer_load;
  logic [LOADERS-1:0][WDR_BITS-1:0] buffer_load_data;
  logic [WDR_BITS-1:0] buffer_data;
  logic window_write;
  logic [WINDOW_INDEX_WIDTH-1:0] window_index;
  logic [LANE_APB_DATA_WIDTH-1:0] window_wdata;
  logic [LANE_APB_DATA_WIDTH-1:0] window_rdata;

  // steps
  thb_lane_step_req_t ict_req;
  thb_lane_step_rsp_t ict_rsp;
  thb_lane_step_req_t repair_req;
  thb_lane_repair_op_e repair_op;
  thb_lane_step_rsp_t repair_rsp;
  logic repairable;
  thb_lane_step_req_t train_req;
  logic train_read;
  logic train_write;
  thb_lane_step_rsp_t train_rsp;

  // lane and group results
  logic [MAX_LANES-1:0] fail_to;
  logic [MAX_LANES-1:0] fail_from;
  logic [MAX_LANES-1:0] train_fail;
  logic [MAX_LANES-1:0] pass;
  logic [MAX_GROUPS-1:0][CODE_WIDTH-1:0] codes;
  logic [MAX_CHANNELS-1:0][MAX_GROUPS-1:0][CODE_WIDTH-1:0] remap;
  logic hr_program;
  logic [CHANNEL_WIDTH-1:0] group_channel;
  logic [GROUP_WIDTH-1:0] group_index;
  thb_lane_group_state_t group_state;
  logic [CODE_WIDTH-1:0] group_code;
  logic lane_read;
  logic [CHANNEL_WIDTH-1:0] lane_channel;
  logic [LANE_WIDTH-1:0] lane_index;
  thb_lane_walk_req_t walk_req;
  logic walk_done;
  thb_lane_walk_req_t ict_walk_req;
  thb_lane_walk_req_t train_walk_req;
  thb_lane_result_t read_result;
  logic read_valid;
  logic tap_valid;
  logic tap_write;
  logic [LANE_WIDTH-1:0] tap_lane;
  logic [MAX_TAP_WIDTH-1:0] tap_value;
  logic fail_valid;
  logic [LANE_WIDTH-1:0] fail_lane;
  logic [MAX_CHANNELS-1:0][MAX_TAP_WIDTH-1:0] reset_tap;

  // PHY of the channel in work
  logic drive_en;
  logic drive_req;
  logic [MAX_LANES-1:0] drive_data;
  logic drive_ack;
  logic sample_req;
  logic sample_ack;
  logic [MAX_LANES-1:0] sample_data;
  logic delay_valid;
  logic delay_all;
  logic delay_write;
  logic [LANE_WIDTH-1:0] delay_lane;
  logic [MAX_TAP_WIDTH-1:0] delay_tap;
  logic check_req;
  logic check_write;
  logic check_ack;
  logic [MAX_LANES-1:0] check_pass;
  logic [MAX_CHANNELS-1:0] training_active;

  // registers
  thb_lane_regs #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_req        (apb_req),
      .apb_rsp        (apb_rsp),
      .rcfg           (rcfg),
      .cmd            (cmd),
      .status         (status),
      .command_done   (command_done),
      .err_set        (err_set),
      .training_active(training_active),
      .group_channel  (group_channel),
      .group_index    (group_index),
      .group_state    (group_state),
      .group_code     (group_code),
      .lane_read      (lane_read),
      .lane_channel   (lane_channel),
      .lane_index     (lane_index),
      .read_valid     (read_valid),
      .read_result    (read_result),
      .window_write   (window_write),
      .window_index   (window_index),
      .window_wdata   (window_wdata),
      .window_rdata   (window_rdata),
      .irq            (irq)
  );

  // flow control
  thb_lane_flow #(
      .CFG       (CFG),
      .scan_req_t(thb_lane_scan_req_t),
      .scan_rsp_t(thb_lane_scan_rsp_t)
  ) u_flow (
      .clk            (clk),
      .rst_n          (rst_n),
      .rcfg           (rcfg),
      .cmd            (cmd),
      .status         (status),
      .command_done   (command_done),
      .err_set        (err_set),
      .channel        (channel),
      .abort          (abort),
      .scan_req       (scan_req),
      .scan_rsp       (scan_rsp),
      .wrck_run       (wrck_run),
      .scan_idle      (scan_idle),
      .ict_scan_req   (ict_scan_req),
      .repair_scan_req(repair_scan_req),
      .train_scan_req (train_scan_req),
      .ict_req        (ict_req),
      .ict_rsp        (ict_rsp),
      .repair_req     (repair_req),
      .repair_op      (repair_op),
      .repair_rsp     (repair_rsp),
      .repairable     (repairable),
      .hr_program     (hr_program),
      .train_req      (train_req),
      .train_read     (train_read),
      .train_write    (train_write),
      .train_rsp      (train_rsp),
      .walk_req       (walk_req),
      .walk_done      (walk_done),
      .ict_walk_req   (ict_walk_req),
      .train_walk_req (train_walk_req),
      .lane_read      (lane_read),
      .lane_channel   (lane_channel),
      .lane_index     (lane_index)
  );

  // scan engine and buffer
  thb_lane_scan #(
      .CFG       (CFG),
      .scan_req_t(thb_lane_scan_req_t),
      .scan_rsp_t(thb_lane_scan_rsp_t)
  ) u_scan (
      .clk            (clk),
      .rst_n          (rst_n),
      .rcfg           (rcfg),
      .run            (wrck_run),
      .scan_req       (scan_req),
      .scan_rsp       (scan_rsp),
      .idle           (scan_idle),
      .buffer_start   (buffer_start),
      .buffer_length  (buffer_length),
      .buffer_shift   (buffer_shift),
      .buffer_shift_in(buffer_shift_in),
      .buffer_first   (buffer_first),
      .wsp            (wsp),
      .wso            (wso)
  );

  thb_lane_scan_buffer #(
      .CFG(CFG)
  ) u_buffer (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (buffer_start),
      .length      (buffer_length),
      .shift       (buffer_shift),
      .shift_in    (buffer_shift_in),
      .first       (buffer_first),
      .load        (buffer_load),
      .load_data   (buffer_load_data),
      .data        (buffer_data),
      .window_write(window_write),
      .window_index(window_index),
      .window_wdata(window_wdata),
      .window_rdata(window_rdata)
  );

  // interconnect test
  thb_lane_ict #(
      .CFG       (CFG),
      .scan_req_t(thb_lane_scan_req_t),
      .scan_rsp_t(thb_lane_scan_rsp_t)
  ) u_ict (
      .clk             (clk),
      .rst_n           (rst_n),
      .rcfg            (rcfg),
      .step_req        (ict_req),
      .step_rsp        (ict_rsp),
      .abort           (abort),
      .codes           (codes),
      .scan_req        (ict_scan_req),
      .scan_rsp        (scan_rsp),
      .buffer_load     (buffer_load[0]),
      .buffer_load_data(buffer_load_data[0]),
      .buffer_data     (buffer_data),
      .drive_en        (drive_en),
      .drive_req       (drive_req),
      .drive_data      (drive_data),
      .drive_ack       (drive_ack),
      .sample_req      (sample_req),
      .sample_ack      (sample_ack),
      .sample_data     (sample_data),
      .fail_to         (fail_to),
      .fail_from       (fail_from),
      .walk_req        (ict_walk_req),
      .walk_done       (walk_done)
  );

  // repair
  thb_lane_repair #(
      .CFG       (CFG),
      .scan_req_t(thb_lane_scan_req_t),
      .scan_rsp_t(thb_lane_scan_rsp_t)
  ) u_repair (
      .clk             (clk),
      .rst_n           (rst_n),
      .rcfg            (rcfg),
      .step_req        (repair_req),
      .op              (repair_op),
      .step_rsp        (repair_rsp),
      .abort           (abort),
      .scan_req        (repair_scan_req),
      .scan_rsp        (scan_rsp),
      .buffer_load     (buffer_load[1]),
      .buffer_load_data(buffer_load_data[1]),
      .buffer_data     (buffer_data),
      .channel         (channel),
      .fail_to         (fail_to),
      .fail_from       (fail_from),
      .train_fail      (train_fail),
      .codes           (codes),
      .remap           (remap),
      .repairable      (repairable),
      .hr_program      (hr_program),
      .group_channel   (group_channel),
      .group_index     (group_index),
      .group_state     (group_state),
      .group_code      (group_code)
  );

  // training
  thb_lane_train #(
      .CFG       (CFG),
      .scan_req_t(thb_lane_scan_req_t),
      .scan_rsp_t(thb_lane_scan_rsp_t)
  ) u_train (
      .clk             (clk),
      .rst_n           (rst_n),
      .rcfg            (rcfg),
      .step_req        (train_req),
      .read_dir        (train_read),
      .write_dir       (train_write),
      .step_rsp        (train_rsp),
      .abort           (abort),
      .scan_req        (train_scan_req),
      .scan_rsp        (scan_rsp),
      .buffer_load     (buffer_load[2]),
      .buffer_load_data(buffer_load_data[2]),
      .buffer_data     (buffer_data),
      .delay_valid     (delay_valid),
      .delay_all       (delay_all),
      .delay_write     (delay_write),
      .delay_lane      (delay_lane),
      .delay_tap       (delay_tap),
      .check_req       (check_req),
      .check_write     (check_write),
      .check_ack       (check_ack),
      .check_pass      (check_pass),
      .training_active (training_active),
      .walk_req        (train_walk_req),
      .walk_done       (walk_done),
      .pass            (pass),
      .tap_valid       (tap_valid),
      .tap_write       (tap_write),
      .tap_lane        (tap_lane),
      .tap_value       (tap_value),
      .fail_valid      (fail_valid),
      .fail_lane       (fail_lane),
      .train_fail      (train_fail)
  );

  thb_lane_results #(
      .CFG(CFG)
  ) u_results (
      .clk        (clk),
      .rst_n      (rst_n),
      .walk_req   (walk_req),
      .walk_done  (walk_done),
      .fail_to    (fail_to),
      .fail_from  (fail_from),
      .pass       (pass),
      .codes      (codes),
      .reset_tap  (reset_tap),
      .min_eye    (rcfg.min_eye),
      .tap_valid  (tap_valid),
      .tap_write  (tap_write),
      .tap_lane   (tap_lane),
      .tap_value  (tap_value),
      .fail_valid (fail_valid),
      .fail_lane  (fail_lane),
      .read_valid (read_valid),
      .read_result(read_result)
  );

  // PHY ports: the channel in work gets the test and training requests
  always_comb begin
    drive_ack   = 1'b0;
    sample_ack  = 1'b0;
    sample_data = '0;
    check_ack   = 1'b0;
    check_pass  = '0;
    reset_tap   = '0;
    for (int index = 0; index < NC; index++) begin
      phy_req[index] = '0;
      phy_req[index].training_active = training_active[index];
      phy_req[index].remap = remap[index];
      reset_tap[index] = phy_rsp[index].reset_tap;
      if (channel == CHANNEL_WIDTH'(index)) begin
        phy_req[index].drive_en = drive_en;
        phy_req[index].drive_req = drive_req;
        phy_req[index].drive_data = drive_data;
        phy_req[index].sample_req = sample_req;
        phy_req[index].delay_valid = delay_valid;
        phy_req[index].delay_all = delay_all;
        phy_req[index].delay_write = delay_write;
        phy_req[index].delay_lane = delay_lane;
        phy_req[index].delay_tap = delay_tap;
        phy_req[index].check_req = check_req;
        phy_req[index].check_write = check_write;
        phy_req[index].check_count = rcfg.check_count;
        drive_ack = phy_rsp[index].drive_ack;
        sample_ack = phy_rsp[index].sample_ack;
        sample_data = phy_rsp[index].sample_data;
        check_ack = phy_rsp[index].check_ack;
        check_pass = phy_rsp[index].check_pass;
      end
    end
  end

  // configuration checks
  if (NC < 1 || NC > MAX_CHANNELS) begin : g_channels_range
    $error("NUM_CHANNELS out of range");
  end
  if (WDR_BITS < MIN_WDR_BITS || WDR_BITS > MAX_WDR_LIMIT) begin : g_wdr_range
    $error("MAX_WDR_BITS out of range");
  end
  if (CFG.TAP_WIDTH < MIN_TAP_WIDTH || CFG.TAP_WIDTH > MAX_TAP_WIDTH) begin : g_tap_range
    $error("TAP_WIDTH out of range");
  end

endmodule
