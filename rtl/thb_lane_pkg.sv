package thb_lane_pkg;

  // lane map choice
  typedef enum logic [0:0] {
    MAP_HBM2 = 1'b0,
    MAP_TEST = 1'b1
  } thb_lane_map_sel_e;

  // build-time configuration
  typedef struct packed {
    int unsigned       NUM_CHANNELS;
    int unsigned       MAX_WDR_BITS;
    int unsigned       TAP_WIDTH;
    thb_lane_map_sel_e LANE_MAP;
  } thb_lane_cfg_t;

  localparam thb_lane_cfg_t THB_LANE_CFG_DEFAULT = '{
      NUM_CHANNELS: 8,
      MAX_WDR_BITS: 512,
      TAP_WIDTH: 6,
      LANE_MAP: MAP_HBM2
  };

  // fixed sizes
  localparam int unsigned MAX_CHANNELS = 8;
  localparam int unsigned CHANNEL_WIDTH = 3;
  localparam int unsigned MAX_LANES = 192;
  localparam int unsigned LANE_WIDTH = 8;
  localparam int unsigned MAX_GROUPS = 18;
  localparam int unsigned GROUP_WIDTH = 5;
  localparam int unsigned CODE_WIDTH = 4;
  localparam int unsigned MIN_TAP_WIDTH = 4;
  localparam int unsigned MAX_TAP_WIDTH = 8;
  localparam int unsigned MIN_WDR_BITS = 192;
  localparam int unsigned MAX_WDR_LIMIT = 2048;
  localparam int unsigned WDR_LEN_WIDTH = 12;
  localparam int unsigned WIR_MAX_BITS = 32;
  localparam int unsigned WIR_LEN_WIDTH = 6;
  localparam int unsigned WIR_POS_WIDTH = 5;
  localparam int unsigned WIR_CH_WIDTH = 3;
  localparam int unsigned HALF_WIDTH = 8;
  localparam int unsigned MIN_WRCK_HALF = 4;
  localparam int unsigned WAIT_WIDTH = 24;
  localparam int unsigned CHECK_COUNT_WIDTH = 16;
  localparam int unsigned ACK_WDOG_WIDTH = 20;
  localparam int unsigned CHECK_WDOG_WIDTH = 24;
  localparam int unsigned SEED_WIDTH = 32;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned WSO_TAKE_DELAY = 3;
  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned MAX_PATTERN_BITS = 8;
  localparam int unsigned PATTERN_WIDTH = 4;
  localparam int unsigned WINDOW_INDEX_WIDTH = 6;
  localparam int unsigned LOADERS = 3;

  // APB register port
  localparam int unsigned LANE_APB_ADDR_WIDTH = 12;
  localparam int unsigned LANE_APB_DATA_WIDTH = 32;
  localparam logic [31:0] LANE_ID_VALUE = 32'h5448_4C01;
  localparam logic [31:0] LANE_ARM_KEY = 32'h4852_4B59;

  typedef struct packed {
    logic                           psel;
    logic                           penable;
    logic                           pwrite;
    logic [LANE_APB_ADDR_WIDTH-1:0] paddr;
    logic [LANE_APB_DATA_WIDTH-1:0] pwdata;
    logic [3:0]                     pstrb;
    logic [2:0]                     pprot;
  } thb_lane_apb_req_t;

  typedef struct packed {
    logic                           pready;
    logic [LANE_APB_DATA_WIDTH-1:0] prdata;
    logic                           pslverr;
  } thb_lane_apb_rsp_t;

  // lane map
  typedef enum logic [1:0] {
    DIR_NONE        = 2'd0,
    DIR_TO_DEVICE   = 2'd1,
    DIR_FROM_DEVICE = 2'd2,
    DIR_BOTH        = 2'd3
  } thb_lane_dir_e;

  typedef enum logic [3:0] {
    KIND_NONE = 4'd0,
    KIND_R    = 4'd1,
    KIND_RRED = 4'd2,
    KIND_C    = 4'd3,
    KIND_CRED = 4'd4,
    KIND_DQ   = 4'd5,
    KIND_DM   = 4'd6,
    KIND_DBI  = 4'd7,
    KIND_PAR  = 4'd8,
    KIND_DERR = 4'd9
  } thb_lane_kind_e;

  typedef struct packed {
    thb_lane_kind_e           kind;
    logic [6:0]               index;
    thb_lane_dir_e            dir;
    logic [LANE_WIDTH-1:0]    phy;
    logic [WDR_LEN_WIDTH-1:0] bnd_to;
    logic [WDR_LEN_WIDTH-1:0] bnd_from;
    logic                     sticky_valid;
    logic [WDR_LEN_WIDTH-1:0] sticky;
    logic                     grouped;
    logic [GROUP_WIDTH-1:0]   group;
    logic [CODE_WIDTH-1:0]    place;
  } thb_lane_entry_t;

  typedef struct packed {
    logic [WDR_LEN_WIDTH-1:0] offset;
    logic [CODE_WIDTH-1:0]    size;
  } thb_lane_group_t;

  typedef struct packed {
    logic [LANE_WIDTH:0]              num_lanes;
    logic [GROUP_WIDTH:0]             num_groups;
    logic [WDR_LEN_WIDTH-1:0]         bnd_length;
    logic [WDR_LEN_WIDTH-1:0]         repair_length;
    logic [WDR_LEN_WIDTH-1:0]         sticky_length;
    thb_lane_group_t [MAX_GROUPS-1:0] groups;
    thb_lane_entry_t [MAX_LANES-1:0]  lanes;
  } thb_lane_map_t;

  // verilator lint_off UNUSEDSIGNAL
  // plain integers keep the tables readable, and each is cut to its field
  function automatic thb_lane_entry_t lane_entry(
      thb_lane_kind_e kind, int unsigned index, thb_lane_dir_e dir, int unsigned phy,
      int unsigned bnd, int sticky, int group, int unsigned place);
    thb_lane_entry_t entry;
    entry              = '0;
    entry.kind         = kind;
    entry.index        = 7'(index);
    entry.dir          = dir;
    entry.phy          = LANE_WIDTH'(phy);
    entry.bnd_to       = WDR_LEN_WIDTH'(bnd);
    entry.bnd_from     = WDR_LEN_WIDTH'(bnd);
    entry.sticky_valid = sticky >= 0;
    entry.sticky       = (sticky >= 0) ? WDR_LEN_WIDTH'(sticky) : '0;
    entry.grouped      = group >= 0;
    entry.group        = (group >= 0) ? GROUP_WIDTH'(group) : '0;
    entry.place        = CODE_WIDTH'(place);
    return entry;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // cleared entry by entry, to keep each fill small
  function automatic thb_lane_map_t empty_lane_map();
    thb_lane_map_t map;
    map.num_lanes = '0;
    map.num_groups = '0;
    map.bnd_length = '0;
    map.repair_length = '0;
    map.sticky_length = '0;
    for (int unsigned group = 0; group < MAX_GROUPS; group++) begin
      map.groups[group] = '0;
    end
    for (int unsigned lane = 0; lane < MAX_LANES; lane++) begin
      map.lanes[lane] = '0;
    end
    return map;
  endfunction

  // Default channel: row group (R[5:0], spare RRED), column group (C[7:0], spare CRED), sixteen
  // byte groups (DQ[7:0], DM, spare DBI), then PAR[3:0] and DERR[3:0] without spares. The PHY
  // index and the boundary bit equal the lane number, and one boundary cell serves both
  // directions.
  function automatic thb_lane_map_t hbm2_lane_map();
    thb_lane_map_t map;
    int unsigned   lane;
    map  = empty_lane_map();
    lane = 0;
    for (int unsigned bit_index = 0; bit_index < 6; bit_index++) begin
      map.lanes[lane] =
          lane_entry(KIND_R, bit_index, DIR_TO_DEVICE, lane, lane, -1, 0, bit_index + 1);
      lane++;
    end
    map.lanes[lane] = lane_entry(KIND_RRED, 0, DIR_TO_DEVICE, lane, lane, -1, 0, 7);
    lane++;
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      map.lanes[lane] =
          lane_entry(KIND_C, bit_index, DIR_TO_DEVICE, lane, lane, -1, 1, bit_index + 1);
      lane++;
    end
    map.lanes[lane] = lane_entry(KIND_CRED, 0, DIR_TO_DEVICE, lane, lane, -1, 1, 9);
    lane++;
    for (int unsigned byte_index = 0; byte_index < 16; byte_index++) begin
      for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
        map.lanes[lane] = lane_entry(
            KIND_DQ,
            8 * byte_index + bit_index,
            DIR_BOTH,
            lane,
            lane,
            int'(10 * byte_index + bit_index),
            int'(2 + byte_index),
            bit_index + 1
        );
        lane++;
      end
      map.lanes[lane] = lane_entry(
          KIND_DM,
          byte_index,
          DIR_BOTH,
          lane,
          lane,
          int'(10 * byte_index + 8),
          int'(2 + byte_index),
          9
      );
      lane++;
      map.lanes[lane] = lane_entry(
          KIND_DBI,
          byte_index,
          DIR_BOTH,
          lane,
          lane,
          int'(10 * byte_index + 9),
          int'(2 + byte_index),
          10
      );
      lane++;
    end
    for (int unsigned bit_index = 0; bit_index < 4; bit_index++) begin
      map.lanes[lane] =
          lane_entry(KIND_PAR, bit_index, DIR_BOTH, lane, lane, int'(160 + bit_index), -1, 0);
      lane++;
    end
    for (int unsigned bit_index = 0; bit_index < 4; bit_index++) begin
      map.lanes[lane] = lane_entry(KIND_DERR, bit_index, DIR_FROM_DEVICE, lane, lane, -1, -1, 0);
      lane++;
    end
    map.groups[0] = '{offset: WDR_LEN_WIDTH'(0), size: CODE_WIDTH'(7)};
    map.groups[1] = '{offset: WDR_LEN_WIDTH'(4), size: CODE_WIDTH'(9)};
    for (int unsigned byte_index = 0; byte_index < 16; byte_index++) begin
      map.groups[2+byte_index] = '{
          offset: WDR_LEN_WIDTH'(8 + 4 * byte_index),
          size: CODE_WIDTH'(10)
      };
    end
    map.num_lanes = (LANE_WIDTH + 1)'(lane);
    map.num_groups = (GROUP_WIDTH + 1)'(18);
    map.bnd_length = WDR_LEN_WIDTH'(lane);
    map.repair_length = WDR_LEN_WIDTH'(72);
    map.sticky_length = WDR_LEN_WIDTH'(164);
    return map;
  endfunction

  // Small channel for tests, with permuted PHY indices and a reversed boundary register to show
  // the mapping: a row group (R0, R1, spare RRED), a byte group (DQ0 to DQ2, spare DBI), PAR0 and
  // DERR0.
  function automatic thb_lane_map_t test_lane_map();
    thb_lane_map_t map;
    map = empty_lane_map();
    map.lanes[0] = lane_entry(KIND_R, 0, DIR_TO_DEVICE, 0, 8, -1, 0, 1);
    map.lanes[1] = lane_entry(KIND_R, 1, DIR_TO_DEVICE, 2, 7, -1, 0, 2);
    map.lanes[2] = lane_entry(KIND_RRED, 0, DIR_TO_DEVICE, 4, 6, -1, 0, 3);
    map.lanes[3] = lane_entry(KIND_DQ, 0, DIR_BOTH, 6, 5, 0, 1, 1);
    map.lanes[4] = lane_entry(KIND_DQ, 1, DIR_BOTH, 8, 4, 1, 1, 2);
    map.lanes[5] = lane_entry(KIND_DQ, 2, DIR_BOTH, 1, 3, 2, 1, 3);
    map.lanes[6] = lane_entry(KIND_DBI, 0, DIR_BOTH, 3, 2, 3, 1, 4);
    map.lanes[7] = lane_entry(KIND_PAR, 0, DIR_BOTH, 5, 1, 4, -1, 0);
    map.lanes[8] = lane_entry(KIND_DERR, 0, DIR_FROM_DEVICE, 7, 0, -1, -1, 0);
    map.groups[0] = '{offset: WDR_LEN_WIDTH'(0), size: CODE_WIDTH'(3)};
    map.groups[1] = '{offset: WDR_LEN_WIDTH'(4), size: CODE_WIDTH'(4)};
    map.num_lanes = (LANE_WIDTH + 1)'(9);
    map.num_groups = (GROUP_WIDTH + 1)'(2);
    map.bnd_length = WDR_LEN_WIDTH'(9);
    map.repair_length = WDR_LEN_WIDTH'(8);
    map.sticky_length = WDR_LEN_WIDTH'(5);
    return map;
  endfunction

  function automatic thb_lane_map_t lane_map(thb_lane_map_sel_e sel);
    return (sel == MAP_TEST) ? test_lane_map() : hbm2_lane_map();
  endfunction

  // interconnect patterns per direction: W true and W complement
  function automatic int unsigned pattern_bits(int unsigned num_lanes);
    return $clog2(num_lanes + 2);
  endfunction

  // 1500 port
  typedef struct packed {
    logic wrck;
    logic wrstn;
    logic select_wir;
    logic capture_wr;
    logic shift_wr;
    logic update_wr;
    logic wsi;
  } thb_lane_wsp_t;

  // scan ops
  typedef enum logic [1:0] {
    SCAN_WIR   = 2'd0,
    SCAN_WDR   = 2'd1,
    SCAN_RESET = 2'd2,
    SCAN_WAIT  = 2'd3
  } thb_lane_scan_kind_e;

  typedef struct packed {
    logic                     valid;
    thb_lane_scan_kind_e      kind;
    logic [WIR_MAX_BITS-1:0]  opcode;
    logic [CHANNEL_WIDTH-1:0] channel;
    logic [WDR_LEN_WIDTH-1:0] length;
    logic                     capture;
    logic                     update;
    logic [WAIT_WIDTH-1:0]    wait_cycles;
  } thb_lane_scan_req_t;

  typedef struct packed {
    logic ready;
    logic done;
  } thb_lane_scan_rsp_t;

  // PHY test and training port, one per channel
  typedef struct packed {
    logic                                  training_active;
    logic [MAX_GROUPS-1:0][CODE_WIDTH-1:0] remap;
    logic                                  drive_en;
    logic                                  drive_req;
    logic [MAX_LANES-1:0]                  drive_data;
    logic                                  sample_req;
    logic                                  delay_valid;
    logic                                  delay_all;
    logic                                  delay_write;
    logic [LANE_WIDTH-1:0]                 delay_lane;
    logic [MAX_TAP_WIDTH-1:0]              delay_tap;
    logic                                  check_req;
    logic                                  check_write;
    logic [CHECK_COUNT_WIDTH-1:0]          check_count;
  } thb_lane_phy_req_t;

  typedef struct packed {
    logic                     drive_ack;
    logic                     sample_ack;
    logic [MAX_LANES-1:0]     sample_data;
    logic                     check_ack;
    logic [MAX_LANES-1:0]     check_pass;
    logic [MAX_TAP_WIDTH-1:0] reset_tap;
  } thb_lane_phy_rsp_t;

  // commands and steps
  typedef enum logic [3:0] {
    CMD_NONE          = 4'd0,
    CMD_FLOW          = 4'd1,
    CMD_STEP          = 4'd2,
    CMD_RAW           = 4'd3,
    CMD_WRAPPER_RESET = 4'd4,
    CMD_HARD_REPAIR   = 4'd5,
    CMD_ABORT         = 4'd6
  } thb_lane_cmd_e;

  typedef enum logic [2:0] {
    STEP_HARD_READ   = 3'd0,
    STEP_ICT         = 3'd1,
    STEP_SOFT_REPAIR = 3'd2,
    STEP_TRAIN_READ  = 3'd3,
    STEP_TRAIN_WRITE = 3'd4
  } thb_lane_step_e;

  typedef enum logic [1:0] {
    OUTCOME_CLEAN        = 2'd0,
    OUTCOME_REPAIRED     = 2'd1,
    OUTCOME_UNREPAIRABLE = 2'd2,
    OUTCOME_FAILED       = 2'd3
  } thb_lane_outcome_e;

  // error causes, in the bit order of the cause registers from bit 2
  typedef struct packed {
    logic check_wdog;
    logic ack_wdog;
    logic hr_mismatch;
    logic hr_refused;
    logic eye_min;
    logic no_spare;
    logic repair_failed;
    logic unrepairable;
  } thb_lane_err_t;

  localparam int unsigned ERR_WIDTH = $bits(thb_lane_err_t);

  // run-time configuration from the registers
  typedef struct packed {
    logic [HALF_WIDTH-1:0]        wrck_half;
    logic [MAX_CHANNELS-1:0]      channel_mask;
    logic [WIR_LEN_WIDTH-1:0]     wir_length;
    logic [WIR_POS_WIDTH-1:0]     wir_channel_pos;
    logic [WIR_CH_WIDTH-1:0]      wir_channel_width;
    logic [WIR_MAX_BITS-1:0]      opc_bypass;
    logic [WIR_MAX_BITS-1:0]      opc_bnd_capture;
    logic [WIR_MAX_BITS-1:0]      opc_bnd_drive;
    logic [WIR_MAX_BITS-1:0]      opc_soft_repair;
    logic [WIR_MAX_BITS-1:0]      opc_hard_repair;
    logic [WIR_MAX_BITS-1:0]      opc_read_pattern;
    logic [WIR_MAX_BITS-1:0]      opc_sticky;
    logic [WDR_LEN_WIDTH-1:0]     len_bnd;
    logic [WDR_LEN_WIDTH-1:0]     len_repair;
    logic [WDR_LEN_WIDTH-1:0]     len_seed;
    logic [WDR_LEN_WIDTH-1:0]     len_sticky;
    logic [SEED_WIDTH-1:0]        read_seed;
    logic [WAIT_WIDTH-1:0]        hr_wait;
    logic [MAX_TAP_WIDTH-1:0]     tap_step;
    logic [MAX_TAP_WIDTH:0]       min_eye;
    logic                         repair_once;
    logic [CHECK_COUNT_WIDTH-1:0] check_count;
    logic [ACK_WDOG_WIDTH-1:0]    ack_wdog;
    logic [CHECK_WDOG_WIDTH-1:0]  check_wdog;
    logic [WIR_MAX_BITS-1:0]      raw_opcode;
    logic [WDR_LEN_WIDTH-1:0]     raw_length;
    logic                         raw_capture;
    logic                         raw_update;
    logic [CHANNEL_WIDTH-1:0]     raw_channel;
  } thb_lane_rcfg_t;

  // command from the registers to flow control
  typedef struct packed {
    logic                     valid;
    thb_lane_cmd_e            cmd;
    thb_lane_step_e           step;
    logic [CHANNEL_WIDTH-1:0] channel;
  } thb_lane_cmd_t;

  // status from flow control
  typedef struct packed {
    logic                     busy;
    logic                     init;
    logic                     hr_program;
    logic                     aborting;
    logic                     aborted;
    logic [CHANNEL_WIDTH-1:0] channel;
    thb_lane_step_e           step;
    logic [MAX_CHANNELS-1:0]  done_mask;
  } thb_lane_status_t;

  // step start and end between flow control and the engines
  typedef struct packed {
    logic                     start;
    logic [CHANNEL_WIDTH-1:0] channel;
  } thb_lane_step_req_t;

  typedef struct packed {
    logic          done;
    thb_lane_err_t err;
  } thb_lane_step_rsp_t;

  // per-group state of one channel
  typedef struct packed {
    thb_lane_outcome_e     outcome;
    logic [CODE_WIDTH-1:0] hard_code;
    logic [CODE_WIDTH-1:0] soft_code;
    logic [CODE_WIDTH-1:0] candidate;
    logic [1:0]            fail_count;
    logic                  no_spare;
  } thb_lane_group_state_t;

  // lane results RAM entry
  typedef struct packed {
    logic                     fail_to;
    logic                     fail_from;
    logic                     train_fail_read;
    logic                     train_fail_write;
    logic [MAX_TAP_WIDTH-1:0] tap_read;
    logic [MAX_TAP_WIDTH-1:0] tap_write;
    logic [MAX_TAP_WIDTH-1:0] eye_start_read;
    logic [MAX_TAP_WIDTH:0]   eye_length_read;
    logic [MAX_TAP_WIDTH-1:0] eye_start_write;
    logic [MAX_TAP_WIDTH:0]   eye_length_write;
    logic [MAX_TAP_WIDTH-1:0] run_start;
    logic                     run_active;
  } thb_lane_result_t;

  // repair unit operations
  typedef enum logic [2:0] {
    REPAIR_HARD_READ       = 3'd0,
    REPAIR_CLASSIFY        = 3'd1,
    REPAIR_CLASSIFY_RETEST = 3'd2,
    REPAIR_CLASSIFY_TRAIN  = 3'd3,
    REPAIR_SOFT            = 3'd4,
    REPAIR_HARD            = 3'd5,
    REPAIR_RESCAN          = 3'd6
  } thb_lane_repair_op_e;

  // walks of the lane results unit
  typedef enum logic [2:0] {
    WALK_INIT    = 3'd0,
    WALK_RECORD  = 3'd1,
    WALK_CLEAR   = 3'd2,
    WALK_EYE     = 3'd3,
    WALK_FINISH  = 3'd4,
    WALK_RESTORE = 3'd5,
    WALK_READ    = 3'd6
  } thb_lane_walk_e;

  typedef struct packed {
    logic                     valid;
    thb_lane_walk_e           walk;
    logic [CHANNEL_WIDTH-1:0] channel;
    logic                     write_dir;
    logic [MAX_TAP_WIDTH-1:0] tap;
    logic [LANE_WIDTH-1:0]    lane;
  } thb_lane_walk_req_t;

endpackage
