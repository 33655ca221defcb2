package thb_pkg;

  // build-time configuration
  typedef struct packed {
    int unsigned NUM_BANKS;
    int unsigned QUEUE_DEPTH;
    int unsigned ROW_WIDTH;
    int unsigned AXI_ID_WIDTH;
  } thb_cfg_t;

  localparam thb_cfg_t THB_CFG_DEFAULT = '{
      NUM_BANKS: 16,
      QUEUE_DEPTH: 32,
      ROW_WIDTH: 14,
      AXI_ID_WIDTH: 8
  };

  // fixed organization
  localparam int unsigned NUM_PC = 2;
  localparam int unsigned NUM_SLOTS = 2;
  localparam int unsigned AXI_ADDR_WIDTH = 32;
  localparam int unsigned AXI_DATA_WIDTH = 512;
  localparam int unsigned AXI_STRB_WIDTH = AXI_DATA_WIDTH / 8;
  localparam int unsigned AXI_DEFAULT_ID_WIDTH = 8;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFFSET_WIDTH = 6;
  localparam int unsigned LINE_ADDR_WIDTH = AXI_ADDR_WIDTH - LINE_OFFSET_WIDTH;
  localparam int unsigned ATOMS_PER_LINE = 2;
  localparam int unsigned ATOM_WIDTH = 256;
  localparam int unsigned ATOM_CHECK_WIDTH = 32;
  localparam int unsigned CODEWORDS_PER_ATOM = 4;
  localparam int unsigned LINE_WIDTH = ATOMS_PER_LINE * ATOM_WIDTH;
  localparam int unsigned LINE_STRB_WIDTH = LINE_WIDTH / 8;
  localparam int unsigned SLOT_DATA_WIDTH = 128;
  localparam int unsigned SLOT_DM_WIDTH = 16;
  localparam int unsigned LINE_COL_WIDTH = 4;
  localparam int unsigned ATOM_COL_WIDTH = 5;
  localparam int unsigned MAX_BANK_WIDTH = 5;
  localparam int unsigned MAX_ROW_WIDTH = 15;
  localparam int unsigned MR_INDEX_WIDTH = 4;
  localparam int unsigned NUM_MR = 1 << MR_INDEX_WIDTH;
  localparam int unsigned MR_OP_WIDTH = 8;
  localparam int unsigned TEMP_WIDTH = 3;
  localparam int unsigned NUM_TEMP_CODES = 1 << TEMP_WIDTH;

  // Buffers. The front end proof defines THB_FORMAL_SIZE as their number of entries, so that its
  // traces can fill them.
`ifdef THB_FORMAL_SIZE
  localparam int unsigned AR_QUEUE_DEPTH = `THB_FORMAL_SIZE;
  localparam int unsigned AW_QUEUE_DEPTH = `THB_FORMAL_SIZE;
  localparam int unsigned ROB_DEPTH = `THB_FORMAL_SIZE;
  localparam int unsigned WDB_DEPTH = `THB_FORMAL_SIZE;
`else
  localparam int unsigned AR_QUEUE_DEPTH = 64;
  localparam int unsigned AW_QUEUE_DEPTH = 32;
  localparam int unsigned ROB_DEPTH = 64;
  localparam int unsigned WDB_DEPTH = 32;
`endif
  localparam int unsigned ROB_IDX_WIDTH = $clog2(ROB_DEPTH);
  localparam int unsigned WDB_IDX_WIDTH = $clog2(WDB_DEPTH);
  localparam int unsigned WDB_COUNT_WIDTH = WDB_IDX_WIDTH + 1;
  localparam int unsigned FWD_DEPTH = 4;
  localparam int unsigned STAGES_PER_PC = 12;
  localparam int unsigned STAGE_IDX_WIDTH = $clog2(STAGES_PER_PC);

  // run-time register widths, all timings in slots (CK)
  localparam int unsigned TIMING_WIDTH = 8;
  localparam int unsigned LONG_TIMING_WIDTH = 10;
  localparam int unsigned REFI_WIDTH = 16;
  localparam int unsigned AGE_WIDTH = 16;
  localparam int unsigned PD_IDLE_WIDTH = 16;
  localparam int unsigned SR_IDLE_WIDTH = 24;
  localparam int unsigned QUEUE_COUNT_WIDTH = 7;
  localparam int unsigned DEBT_WIDTH = 5;
  localparam int unsigned LOG_COUNT_WIDTH = 16;
  localparam int unsigned STAMP_WIDTH = 32;

  // command enums
  typedef enum logic [3:0] {
    ROW_NOP   = 4'd0,
    ROW_ACT   = 4'd1,
    ROW_PRE   = 4'd2,
    ROW_PREA  = 4'd3,
    ROW_REFSB = 4'd4,
    ROW_REF   = 4'd5,
    ROW_PDE   = 4'd6,
    ROW_PDX   = 4'd7,
    ROW_SRE   = 4'd8,
    ROW_SRX   = 4'd9
  } thb_row_cmd_e;

  typedef enum logic [2:0] {
    COL_NOP = 3'd0,
    COL_RD  = 3'd1,
    COL_RDA = 3'd2,
    COL_WR  = 3'd3,
    COL_WRA = 3'd4,
    COL_MRS = 3'd5
  } thb_col_cmd_e;

  typedef enum logic [1:0] {
    PAGE_OPEN     = 2'd0,
    PAGE_CLOSED   = 2'd1,
    PAGE_ADAPTIVE = 2'd2
  } thb_page_e;

  // refresh rate of a TEMP code, as a multiple of the normal rate
  typedef enum logic [2:0] {
    RATE_QUARTER = 3'd0,
    RATE_HALF    = 3'd1,
    RATE_NORMAL  = 3'd2,
    RATE_DOUBLE  = 3'd3,
    RATE_QUAD    = 3'd4
  } thb_rate_e;

  typedef enum logic [1:0] {
    PWR_ACTIVE     = 2'd0,
    PWR_POWER_DOWN = 2'd1,
    PWR_SELF_REF   = 2'd2
  } thb_power_e;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  // AXI4 slave port
  typedef struct packed {
    logic [AXI_DEFAULT_ID_WIDTH-1:0] id;
    logic [AXI_ADDR_WIDTH-1:0]       addr;
    logic [7:0]                      len;
    logic [2:0]                      size;
    logic [1:0]                      burst;
    logic                            lock;
    logic [3:0]                      cache;
    logic [2:0]                      prot;
    logic [3:0]                      qos;
  } thb_axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_WIDTH-1:0] data;
    logic [AXI_STRB_WIDTH-1:0] strb;
    logic                      last;
  } thb_axi_w_t;

  typedef struct packed {
    logic [AXI_DEFAULT_ID_WIDTH-1:0] id;
    logic [1:0]                      resp;
  } thb_axi_b_t;

  typedef struct packed {
    logic [AXI_DEFAULT_ID_WIDTH-1:0] id;
    logic [AXI_DATA_WIDTH-1:0]       data;
    logic [1:0]                      resp;
    logic                            last;
  } thb_axi_r_t;

  typedef struct packed {
    thb_axi_ax_t aw;
    logic        aw_valid;
    thb_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    thb_axi_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } thb_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    logic       b_valid;
    thb_axi_b_t b;
    logic       ar_ready;
    logic       r_valid;
    thb_axi_r_t r;
  } thb_axi_rsp_t;

  // APB register port
  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam int unsigned APB_DATA_WIDTH = 32;

  typedef struct packed {
    logic                      psel;
    logic                      penable;
    logic                      pwrite;
    logic [APB_ADDR_WIDTH-1:0] paddr;
    logic [APB_DATA_WIDTH-1:0] pwdata;
    logic [3:0]                pstrb;
    logic [2:0]                pprot;
  } thb_apb_req_t;

  typedef struct packed {
    logic                      pready;
    logic [APB_DATA_WIDTH-1:0] prdata;
    logic                      pslverr;
  } thb_apb_rsp_t;

  // PHY command slots
  typedef struct packed {
    thb_row_cmd_e              cmd;
    logic                      pc;
    logic [MAX_BANK_WIDTH-1:0] bank;
    logic [MAX_ROW_WIDTH-1:0]  row;
  } thb_row_slot_t;

  typedef struct packed {
    thb_col_cmd_e              cmd;
    logic                      pc;
    logic [MAX_BANK_WIDTH-1:0] bank;
    logic [ATOM_COL_WIDTH-1:0] col;
    logic [MR_OP_WIDTH-1:0]    mr_op;
  } thb_col_slot_t;

  typedef struct packed {
    logic                       valid;
    logic [SLOT_DATA_WIDTH-1:0] data;
    logic [SLOT_DM_WIDTH-1:0]   dm;
  } thb_slot_data_t;

  typedef struct packed {
    logic                                       dram_rst_n;
    logic                                       cke;
    thb_row_slot_t [NUM_SLOTS-1:0]              row;
    thb_col_slot_t [NUM_SLOTS-1:0]              col;
    thb_slot_data_t [NUM_PC-1:0][NUM_SLOTS-1:0] wdata;
  } thb_phy_req_t;

  typedef struct packed {
    logic                                       ready;
    logic [TEMP_WIDTH-1:0]                      temp;
    logic                                       cattrip;
    logic [NUM_PC-1:0]                          par_ca;
    logic [NUM_PC-1:0]                          par_wd;
    logic [NUM_PC-1:0]                          par_rd;
    thb_slot_data_t [NUM_PC-1:0][NUM_SLOTS-1:0] rdata;
  } thb_phy_rsp_t;

  // run-time configuration from the register file
  typedef struct packed {
    logic [TIMING_WIDTH-1:0]      rl;
    logic [TIMING_WIDTH-1:0]      wl;
    logic [TIMING_WIDTH-1:0]      trcd;
    logic [TIMING_WIDTH-1:0]      trp;
    logic [TIMING_WIDTH-1:0]      tras;
    logic [TIMING_WIDTH-1:0]      trc;
    logic [TIMING_WIDTH-1:0]      trrd;
    logic [TIMING_WIDTH-1:0]      tfaw;
    logic [TIMING_WIDTH-1:0]      tccd;
    logic [TIMING_WIDTH-1:0]      twtr;
    logic [TIMING_WIDTH-1:0]      trtw;
    logic [TIMING_WIDTH-1:0]      twr;
    logic [TIMING_WIDTH-1:0]      trtp;
    logic [TIMING_WIDTH-1:0]      trrefd;
    logic [TIMING_WIDTH-1:0]      txp;
    logic [TIMING_WIDTH-1:0]      tcke;
    logic [TIMING_WIDTH-1:0]      tmrd;
    logic [LONG_TIMING_WIDTH-1:0] trfc;
    logic [LONG_TIMING_WIDTH-1:0] trfcsb;
    logic [LONG_TIMING_WIDTH-1:0] txs;
    logic [REFI_WIDTH-1:0]        trefi;
  } thb_timing_t;

  typedef struct packed {
    logic [4:0]                     pc_bit;
    logic [LINE_COL_WIDTH-1:0][4:0] col_bit;
    logic [MAX_BANK_WIDTH-1:0][4:0] bank_bit;
    logic [4:0]                     row_base;
    logic                           hash_en;
    logic [3:0]                     hash_base;
  } thb_map_t;

  typedef struct packed {
    thb_page_e                    page;
    logic [AGE_WIDTH-1:0]         age_cap;
    logic [QUEUE_COUNT_WIDTH-1:0] wr_high;
    logic [QUEUE_COUNT_WIDTH-1:0] wr_low;
    logic [WDB_COUNT_WIDTH-1:0]   wdb_high;
  } thb_sched_cfg_t;

  typedef struct packed {
    logic                           enable;
    logic                           per_bank;
    logic [3:0]                     postpone;
    logic [3:0]                     pull_in;
    thb_rate_e [NUM_TEMP_CODES-1:0] temp_rate;
  } thb_ref_cfg_t;

  typedef struct packed {
    logic                     pd_enable;
    logic [PD_IDLE_WIDTH-1:0] pd_idle;
    logic                     sr_enable;
    logic [SR_IDLE_WIDTH-1:0] sr_idle;
    logic                     sr_request;
  } thb_pwr_cfg_t;

  typedef struct packed {
    logic           enable;
    logic           ecc_enable;
    thb_timing_t    timing;
    thb_map_t       map;
    thb_sched_cfg_t sched;
    thb_ref_cfg_t   refresh;
    thb_pwr_cfg_t   power;
  } thb_rcfg_t;

  // line requests from the front end to a scheduler
  typedef struct packed {
    logic                      pc;
    logic [MAX_BANK_WIDTH-1:0] bank;
    logic [MAX_ROW_WIDTH-1:0]  row;
    logic [LINE_COL_WIDTH-1:0] col;
    logic [ATOMS_PER_LINE-1:0] atoms;
    logic [ROB_IDX_WIDTH-1:0]  rob;
  } thb_rd_req_t;

  typedef struct packed {
    logic                      pc;
    logic [MAX_BANK_WIDTH-1:0] bank;
    logic [MAX_ROW_WIDTH-1:0]  row;
    logic [LINE_COL_WIDTH-1:0] col;
    logic [ATOMS_PER_LINE-1:0] atoms;
    logic [ATOMS_PER_LINE-1:0] full;
    logic [WDB_IDX_WIDTH-1:0]  wdb;
  } thb_wr_req_t;

  // forwarded read, copied from a WDB slot into the forward buffer
  typedef struct packed {
    logic                     valid;
    logic [ROB_IDX_WIDTH-1:0] rob;
    logic [WDB_IDX_WIDTH-1:0] wdb;
  } thb_fwd_t;

  // column command tag, carried through capture
  typedef struct packed {
    logic                       rmw;
    logic [STAGE_IDX_WIDTH-1:0] stage;
    logic [ROB_IDX_WIDTH-1:0]   rob;
    logic [WDB_IDX_WIDTH-1:0]   wdb;
    logic                       atom;
    logic                       last;
  } thb_col_tag_t;

  // candidates offered to the command path
  typedef struct packed {
    logic                      valid;
    thb_row_cmd_e              cmd;
    logic                      pc;
    logic [MAX_BANK_WIDTH-1:0] bank;
    logic [MAX_ROW_WIDTH-1:0]  row;
  } thb_row_cand_t;

  typedef struct packed {
    logic                      valid;
    thb_col_cmd_e              cmd;
    logic                      pc;
    logic [MAX_BANK_WIDTH-1:0] bank;
    logic [MAX_ROW_WIDTH-1:0]  row;
    logic [ATOM_COL_WIDTH-1:0] col;
    logic [MR_OP_WIDTH-1:0]    mr_op;
    thb_col_tag_t              tag;
  } thb_col_cand_t;

  localparam int unsigned NUM_ROW_CAND = 6;
  localparam int unsigned NUM_COL_CAND = 3;
  localparam int unsigned NUM_CAND = NUM_ROW_CAND + NUM_COL_CAND;

  // row candidate index: scheduler ACT and PRE per PC, refresh and power, init
  localparam int unsigned RC_ACT0 = 0;
  localparam int unsigned RC_PRE0 = 1;
  localparam int unsigned RC_ACT1 = 2;
  localparam int unsigned RC_PRE1 = 3;
  localparam int unsigned RC_MAINT = 4;
  localparam int unsigned RC_INIT = 5;

  // column candidate index: scheduler per PC, init
  localparam int unsigned CC_PC0 = 0;
  localparam int unsigned CC_PC1 = 1;
  localparam int unsigned CC_INIT = 2;

  // write staging load, scheduler to command path
  typedef struct packed {
    logic                       valid;
    logic [STAGE_IDX_WIDTH-1:0] stage;
    logic [WDB_IDX_WIDTH-1:0]   wdb;
    logic [ATOMS_PER_LINE-1:0]  atoms;
    logic [ATOMS_PER_LINE-1:0]  merge;
    logic [MAX_BANK_WIDTH-1:0]  bank;
    logic [MAX_ROW_WIDTH-1:0]   row;
    logic [LINE_COL_WIDTH-1:0]  col;
  } thb_stg_load_t;

  // WDB line as read by the command path
  typedef struct packed {
    logic [LINE_WIDTH-1:0]      data;
    logic [LINE_STRB_WIDTH-1:0] strb;
  } thb_wdb_line_t;

  // read line returned to the front end
  typedef struct packed {
    logic                     valid;
    logic [ROB_IDX_WIDTH-1:0] rob;
    logic [LINE_WIDTH-1:0]    data;
    logic                     error;
  } thb_rd_line_t;

  // atom on its way through the decoder
  typedef struct packed {
    logic [ATOM_WIDTH-1:0]       data;
    logic [ATOM_CHECK_WIDTH-1:0] check;
  } thb_atom_t;

  // decoder tag
  typedef struct packed {
    thb_col_tag_t              col_tag;
    logic [MAX_BANK_WIDTH-1:0] bank;
    logic [MAX_ROW_WIDTH-1:0]  row;
    logic [ATOM_COL_WIDTH-1:0] col;
  } thb_dec_tag_t;

  // error address as logged
  typedef struct packed {
    logic                      pc;
    logic [MAX_BANK_WIDTH-1:0] bank;
    logic [MAX_ROW_WIDTH-1:0]  row;
    logic [ATOM_COL_WIDTH-1:0] col;
    logic [1:0]                codeword;
  } thb_err_addr_t;

  // RMW read that found an uncorrectable codeword
  typedef struct packed {
    logic          valid;
    thb_err_addr_t addr;
  } thb_rmw_err_t;

  // error logs, ECC and parity unit to the register file
  typedef struct packed {
    logic [LOG_COUNT_WIDTH-1:0] ce_count;
    thb_err_addr_t              ce_addr;
    logic [LOG_COUNT_WIDTH-1:0] ue_count;
    thb_err_addr_t              ue_addr;
    logic [LOG_COUNT_WIDTH-1:0] rmw_ue_count;
    thb_err_addr_t              rmw_ue_addr;
    logic [LOG_COUNT_WIDTH-1:0] par_ca_count;
    logic [LOG_COUNT_WIDTH-1:0] par_wd_count;
    logic [LOG_COUNT_WIDTH-1:0] par_rd_count;
    logic                       par_first_valid;
    logic [1:0]                 par_first_kind;
    logic [NUM_PC-1:0]          par_first_pc;
    logic [STAMP_WIDTH-1:0]     par_first_stamp;
    logic [LOG_COUNT_WIDTH-1:0] phy_err_count;
    logic [NUM_PC-1:0]          phy_err_pc;
  } thb_err_log_t;

  // interrupt sources, one pulse per event
  typedef struct packed {
    logic cattrip;
    logic phy_err;
    logic par_rd;
    logic par_wd;
    logic par_ca;
    logic rmw_ue;
    logic ue;
    logic ce;
    logic init_done;
  } thb_irq_t;

  // refresh and power status
  typedef struct packed {
    logic                              shutdown;
    logic                              shutdown_done;
    thb_power_e                        power;
    logic [NUM_PC-1:0][DEBT_WIDTH-1:0] debt;
  } thb_ref_stat_t;

endpackage
