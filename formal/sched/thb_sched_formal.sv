module thb_sched_formal
  import thb_pkg::*;
#(
    localparam int unsigned NUM_BANKS = 4,
    localparam int unsigned BANK_WIDTH = 2,
    localparam int unsigned QUEUE_DEPTH = 8,
    localparam int unsigned ROW_WIDTH = 12,
    localparam int unsigned NUM_TAGS = 8,
    localparam int unsigned TAG_WIDTH = 3,
    localparam int unsigned NUM_REQS = 2 * NUM_TAGS,
    localparam int unsigned QUEUE_WIDTH = 3,
    localparam int unsigned ORDER_WIDTH = 8,
    localparam int unsigned NUM_ROWS = 2,
    localparam int unsigned NUM_COLS = 2
) (
    input logic                              clk,
    input thb_rd_req_t                       rd_req,
    input logic                              rd_req_valid,
    input thb_wr_req_t                       wr_req,
    input logic                              wr_req_valid,
    input logic                              fwd_ready,
    input logic        [WDB_COUNT_WIDTH-1:0] wdb_count,
    input logic        [      NUM_BANKS-1:0] act_soon,
    input logic        [      NUM_BANKS-1:0] ref_block,
    input logic                              act_issue,
    input logic                              pre_issue,
    input logic                              col_issue,
    input logic                              maint_close,
    input logic        [     BANK_WIDTH-1:0] maint_bank,
    input logic        [  STAGES_PER_PC-1:0] stage_go
);

  localparam thb_cfg_t CFG = '{
      NUM_BANKS: NUM_BANKS,
      QUEUE_DEPTH: QUEUE_DEPTH,
      ROW_WIDTH: ROW_WIDTH,
      AXI_ID_WIDTH: AXI_DEFAULT_ID_WIDTH
  };

  typedef enum logic [1:0] {
    STAGE_IDLE  = 2'd0,
    STAGE_MERGE = 2'd1,
    STAGE_READY = 2'd2,
    STAGE_DRAIN = 2'd3
  } stage_e;

  // reset for the first cycle only, and run-time registers held constant from an arbitrary value
  logic      started = 1'b0;
  logic      rst_n;
  thb_rcfg_t rcfg;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    rcfg    <= rcfg;
  end

  assign rst_n = started;

  // unit under proof
  logic                                             rd_req_ready;
  logic                                             wr_req_ready;
  thb_fwd_t                                         fwd;
  logic          [    NUM_BANKS-1:0]                bank_open;
  logic          [    NUM_BANKS-1:0][ROW_WIDTH-1:0] bank_row;
  thb_row_cand_t                                    act_cand;
  thb_row_cand_t                                    pre_cand;
  thb_col_cand_t                                    col_cand;
  thb_stg_load_t                                    stg_load;
  logic          [STAGES_PER_PC-1:0]                stg_idle;
  logic          [STAGES_PER_PC-1:0]                stg_ready;
  logic          [    NUM_BANKS-1:0]                bank_queued;
  logic                                             idle;

  thb_sched #(
      .CFG(CFG),
      .PC (0)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .rcfg        (rcfg),
      .rd_req      (rd_req),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .wr_req      (wr_req),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .fwd         (fwd),
      .fwd_ready   (fwd_ready),
      .wdb_count   (wdb_count),
      .bank_open   (bank_open),
      .bank_row    (bank_row),
      .act_soon    (act_soon),
      .ref_block   (ref_block),
      .act_cand    (act_cand),
      .pre_cand    (pre_cand),
      .col_cand    (col_cand),
      .act_issue   (act_issue),
      .pre_issue   (pre_issue),
      .col_issue   (col_issue),
      .stg_load    (stg_load),
      .stg_idle    (stg_idle),
      .stg_ready   (stg_ready),
      .bank_queued (bank_queued),
      .idle        (idle)
  );

  // issued column command, decoded
  logic                  col_read;
  logic                  col_rmw;
  logic                  col_write;
  logic                  col_precharge;
  logic                  col_atom;
  logic [BANK_WIDTH-1:0] col_bank;
  logic [ ROW_WIDTH-1:0] col_row;
  logic [ TAG_WIDTH-1:0] col_rob;
  logic [ TAG_WIDTH-1:0] col_wdb;

  assign col_read = col_issue && (col_cand.cmd == COL_RD || col_cand.cmd == COL_RDA)
      && !col_cand.tag.rmw;
  assign col_rmw = col_issue && (col_cand.cmd == COL_RD || col_cand.cmd == COL_RDA)
      && col_cand.tag.rmw;
  assign col_write = col_issue && (col_cand.cmd == COL_WR || col_cand.cmd == COL_WRA);
  assign col_precharge = col_cand.cmd == COL_RDA || col_cand.cmd == COL_WRA;
  assign col_atom = col_cand.col[0];
  assign col_bank = col_cand.bank[BANK_WIDTH-1:0];
  assign col_row = col_cand.row[ROW_WIDTH-1:0];
  assign col_rob = col_cand.tag.rob[TAG_WIDTH-1:0];
  assign col_wdb = col_cand.tag.wdb[TAG_WIDTH-1:0];

  // bank state from the issued commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_open <= '0;
      bank_row  <= '0;
    end else begin
      if (pre_issue) bank_open[pre_cand.bank[BANK_WIDTH-1:0]] <= 1'b0;
      if (maint_close) bank_open[maint_bank] <= 1'b0;
      if (col_issue && col_precharge) bank_open[col_bank] <= 1'b0;
      if (act_issue) begin
        bank_open[act_cand.bank[BANK_WIDTH-1:0]] <= 1'b1;
        bank_row[act_cand.bank[BANK_WIDTH-1:0]]  <= act_cand.row[ROW_WIDTH-1:0];
      end
    end
  end

  // requests in flight, by ROB and WDB slot
  logic [NUM_TAGS-1:0]                      rd_live;
  logic [NUM_TAGS-1:0][ ATOMS_PER_LINE-1:0] rd_left;
  logic [NUM_TAGS-1:0][     BANK_WIDTH-1:0] rd_bank;
  logic [NUM_TAGS-1:0][      ROW_WIDTH-1:0] rd_row;
  logic [NUM_TAGS-1:0][ LINE_COL_WIDTH-1:0] rd_col;
  logic [NUM_TAGS-1:0]                      wr_live;
  logic [NUM_TAGS-1:0][ ATOMS_PER_LINE-1:0] wr_left;
  logic [NUM_TAGS-1:0][ ATOMS_PER_LINE-1:0] wr_atoms;
  logic [NUM_TAGS-1:0][ ATOMS_PER_LINE-1:0] wr_full;
  logic [NUM_TAGS-1:0][ ATOMS_PER_LINE-1:0] wr_merge;
  logic [NUM_TAGS-1:0]                      wr_staged;
  logic [NUM_TAGS-1:0][STAGE_IDX_WIDTH-1:0] wr_stage;
  logic [NUM_TAGS-1:0][     BANK_WIDTH-1:0] wr_bank;
  logic [NUM_TAGS-1:0][      ROW_WIDTH-1:0] wr_row;
  logic [NUM_TAGS-1:0][ LINE_COL_WIDTH-1:0] wr_col;

`ifdef SCHED_INVARIANTS
  // entry order over all requests, reads at 0 and writes at NUM_TAGS: precedes[a][b] when a entered
  // before b, which for a read and a write of one cycle means the read
  logic [NUM_REQS-1:0][NUM_REQS-1:0] precedes;
`else
  // entry cycle of each request, which cannot wrap within the bounded depths
  logic [ORDER_WIDTH-1:0] now;
  logic [NUM_TAGS-1:0][ORDER_WIDTH-1:0] rd_stamp;
  logic [NUM_TAGS-1:0][ORDER_WIDTH-1:0] wr_stamp;
`endif

  // staging registers
  stage_e [STAGES_PER_PC-1:0]                     stage_state;
  logic   [STAGES_PER_PC-1:0][     TAG_WIDTH-1:0] stage_wdb;
  logic   [STAGES_PER_PC-1:0][ATOMS_PER_LINE-1:0] stage_merge;

  // second command of a started line
  logic                                           expect_valid;
  logic                                           expect_write;
  logic                                           expect_rmw;
  logic   [    TAG_WIDTH-1:0]                     expect_tag;
  logic                                           expect_atom;
  logic   [   BANK_WIDTH-1:0]                     expect_bank;

  logic                                           rd_fire;
  logic                                           wr_fire;
  logic   [    TAG_WIDTH-1:0]                     rd_tag;
  logic   [    TAG_WIDTH-1:0]                     wr_tag;
  logic   [   BANK_WIDTH-1:0]                     rd_bank_in;
  logic   [   BANK_WIDTH-1:0]                     wr_bank_in;
  logic   [    ROW_WIDTH-1:0]                     rd_row_in;
  logic   [    ROW_WIDTH-1:0]                     wr_row_in;

  assign rd_fire = rd_req_valid && rd_req_ready;
  assign wr_fire = wr_req_valid && wr_req_ready;
  assign rd_tag = rd_req.rob[TAG_WIDTH-1:0];
  assign wr_tag = wr_req.wdb[TAG_WIDTH-1:0];
  assign rd_bank_in = rd_req.bank[BANK_WIDTH-1:0];
  assign wr_bank_in = wr_req.bank[BANK_WIDTH-1:0];
  assign rd_row_in = rd_req.row[ROW_WIDTH-1:0];
  assign wr_row_in = wr_req.row[ROW_WIDTH-1:0];

  // requests whose last column command issues in this cycle
  logic [NUM_TAGS-1:0] rd_ending;
  logic [NUM_TAGS-1:0] wr_ending;

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      rd_ending[t] = col_read && col_rob == TAG_WIDTH'(t)
          && (rd_left[t] & ~(ATOMS_PER_LINE'(1) << col_atom)) == '0;
      wr_ending[t] = col_write && col_wdb == TAG_WIDTH'(t)
          && (wr_left[t] & ~(ATOMS_PER_LINE'(1) << col_atom)) == '0;
    end
  end

  // requests side by side, reads first
  logic [NUM_REQS-1:0]                     req_live;
  logic [NUM_REQS-1:0][    BANK_WIDTH-1:0] req_bank;
  logic [NUM_REQS-1:0][     ROW_WIDTH-1:0] req_row;
  logic [NUM_REQS-1:0][LINE_COL_WIDTH-1:0] req_col;
  logic [NUM_REQS-1:0][ATOMS_PER_LINE-1:0] req_left;
  logic [NUM_REQS-1:0][      NUM_REQS-1:0] req_same_line;

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      req_live[t] = rd_live[t];
      req_bank[t] = rd_bank[t];
      req_row[t] = rd_row[t];
      req_col[t] = rd_col[t];
      req_left[t] = rd_left[t];
      req_live[NUM_TAGS+t] = wr_live[t];
      req_bank[NUM_TAGS+t] = wr_bank[t];
      req_row[NUM_TAGS+t] = wr_row[t];
      req_col[NUM_TAGS+t] = wr_col[t];
      req_left[NUM_TAGS+t] = wr_left[t];
    end
    for (int a = 0; a < NUM_REQS; a++) begin
      for (int b = 0; b < NUM_REQS; b++) begin
        req_same_line[a][b] = req_bank[a] == req_bank[b] && req_row[a] == req_row[b]
            && req_col[a] == req_col[b];
      end
    end
  end

`ifdef SCHED_INVARIANTS
  // youngest pending request of the incoming read's line
  logic [ NUM_REQS-1:0] rd_line_match;
  logic                 pred_valid;
  logic                 pred_write;
  logic [TAG_WIDTH-1:0] pred_tag;

  always_comb begin
    for (int q = 0; q < NUM_REQS; q++) begin
      rd_line_match[q] = req_live[q] && req_bank[q] == rd_bank_in && req_row[q] == rd_row_in
          && req_col[q] == rd_req.col;
    end
    pred_valid = 1'b0;
    pred_write = 1'b0;
    pred_tag   = '0;
    for (int q = 0; q < NUM_REQS; q++) begin
      if (rd_line_match[q] && (rd_line_match & precedes[q]) == '0) begin
        pred_valid = 1'b1;
        pred_write = q >= NUM_TAGS;
        pred_tag   = TAG_WIDTH'(q);
      end
    end
  end

  // older pending request of the line of the issued column command
  logic                      issue_live;
  logic [      NUM_REQS-1:0] issue_req;
  logic [    BANK_WIDTH-1:0] issue_bank;
  logic [     ROW_WIDTH-1:0] issue_row;
  logic [LINE_COL_WIDTH-1:0] issue_col;
  logic [ATOMS_PER_LINE-1:0] issue_left;
  logic                      older_pending;

  always_comb begin
    issue_live = 1'b0;
    issue_req  = '0;
    issue_bank = '0;
    issue_row  = '0;
    issue_col  = '0;
    issue_left = '0;
    if (col_read) begin
      issue_live = rd_live[col_rob];
      issue_req[col_rob] = 1'b1;
      issue_bank = rd_bank[col_rob];
      issue_row = rd_row[col_rob];
      issue_col = rd_col[col_rob];
      issue_left = rd_left[col_rob];
    end else if (col_rmw || col_write) begin
      issue_live = wr_live[col_wdb] && wr_staged[col_wdb];
      issue_req[NUM_TAGS+col_wdb] = 1'b1;
      issue_bank = wr_bank[col_wdb];
      issue_row = wr_row[col_wdb];
      issue_col = wr_col[col_wdb];
      issue_left = col_rmw ? stage_merge[col_cand.tag.stage] : wr_left[col_wdb];
    end
    older_pending = 1'b0;
    for (int q = 0; q < NUM_REQS; q++) begin
      if (req_live[q] && req_bank[q] == issue_bank && req_row[q] == issue_row
          && req_col[q] == issue_col && (precedes[q] & issue_req) != '0) begin
        older_pending = 1'b1;
      end
    end
  end

`else
  // youngest pending request of the incoming read's line
  logic                 pred_valid;
  logic                 pred_write;
  logic [TAG_WIDTH-1:0] pred_tag;
  logic [ORDER_WIDTH:0] pred_stamp;

  always_comb begin
    pred_valid = 1'b0;
    pred_write = 1'b0;
    pred_tag   = '0;
    pred_stamp = '0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (rd_live[t] && rd_bank[t] == rd_bank_in && rd_row[t] == rd_row_in
          && rd_col[t] == rd_req.col && (!pred_valid || {rd_stamp[t], 1'b0} > pred_stamp)) begin
        pred_valid = 1'b1;
        pred_write = 1'b0;
        pred_tag   = TAG_WIDTH'(t);
        pred_stamp = {rd_stamp[t], 1'b0};
      end
      if (wr_live[t] && wr_bank[t] == rd_bank_in && wr_row[t] == rd_row_in
          && wr_col[t] == rd_req.col && (!pred_valid || {wr_stamp[t], 1'b1} > pred_stamp)) begin
        pred_valid = 1'b1;
        pred_write = 1'b1;
        pred_tag   = TAG_WIDTH'(t);
        pred_stamp = {wr_stamp[t], 1'b1};
      end
    end
  end

  // older pending request of the line of the issued column command
  logic                      issue_live;
  logic [    BANK_WIDTH-1:0] issue_bank;
  logic [     ROW_WIDTH-1:0] issue_row;
  logic [LINE_COL_WIDTH-1:0] issue_col;
  logic [     ORDER_WIDTH:0] issue_stamp;
  logic [ATOMS_PER_LINE-1:0] issue_left;
  logic                      older_pending;

  always_comb begin
    issue_live  = 1'b0;
    issue_bank  = '0;
    issue_row   = '0;
    issue_col   = '0;
    issue_stamp = '0;
    issue_left  = '0;
    if (col_read) begin
      issue_live  = rd_live[col_rob];
      issue_bank  = rd_bank[col_rob];
      issue_row   = rd_row[col_rob];
      issue_col   = rd_col[col_rob];
      issue_stamp = {rd_stamp[col_rob], 1'b0};
      issue_left  = rd_left[col_rob];
    end else if (col_rmw || col_write) begin
      issue_live  = wr_live[col_wdb] && wr_staged[col_wdb];
      issue_bank  = wr_bank[col_wdb];
      issue_row   = wr_row[col_wdb];
      issue_col   = wr_col[col_wdb];
      issue_stamp = {wr_stamp[col_wdb], 1'b1};
      issue_left  = col_rmw ? stage_merge[col_cand.tag.stage] : wr_left[col_wdb];
    end
    older_pending = 1'b0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (rd_live[t] && rd_bank[t] == issue_bank && rd_row[t] == issue_row
          && rd_col[t] == issue_col && {rd_stamp[t], 1'b0} < issue_stamp) begin
        older_pending = 1'b1;
      end
      if (wr_live[t] && wr_bank[t] == issue_bank && wr_row[t] == issue_row
          && wr_col[t] == issue_col && {wr_stamp[t], 1'b1} < issue_stamp) begin
        older_pending = 1'b1;
      end
    end
  end

`endif

  logic [ATOMS_PER_LINE-1:0] issue_rest;
  logic                      line_started;

  assign issue_rest   = issue_left & ~(ATOMS_PER_LINE'(1) << col_atom);
  assign line_started = col_issue && issue_rest != '0;

  // monitor state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_live      <= '0;
      rd_left      <= '0;
      rd_bank      <= '0;
      rd_row       <= '0;
      rd_col       <= '0;
      wr_live      <= '0;
      wr_left      <= '0;
      wr_atoms     <= '0;
      wr_full      <= '0;
      wr_merge     <= '0;
      wr_staged    <= '0;
      wr_stage     <= '0;
      wr_bank      <= '0;
      wr_row       <= '0;
      wr_col       <= '0;
      stage_state  <= {STAGES_PER_PC{STAGE_IDLE}};
      stage_wdb    <= '0;
      stage_merge  <= '0;
      expect_valid <= 1'b0;
      expect_write <= 1'b0;
      expect_rmw   <= 1'b0;
      expect_tag   <= '0;
      expect_atom  <= 1'b0;
      expect_bank  <= '0;
    end else begin
      // column issue
      if (col_read) begin
        rd_left[col_rob][col_atom] <= 1'b0;
        if (rd_ending[col_rob]) rd_live[col_rob] <= 1'b0;
      end
      if (col_rmw) stage_merge[col_cand.tag.stage][col_atom] <= 1'b0;
      if (col_write) begin
        wr_left[col_wdb][col_atom] <= 1'b0;
        if (wr_ending[col_wdb]) wr_live[col_wdb] <= 1'b0;
      end

      if (col_issue) begin
        expect_valid <= line_started;
        expect_write <= col_write;
        expect_rmw   <= col_rmw;
        expect_tag   <= col_read ? col_rob : col_wdb;
        expect_atom  <= ~col_atom;
        expect_bank  <= col_bank;
      end

      // acceptance
      if (rd_fire && !fwd.valid) begin
        rd_live[rd_tag] <= 1'b1;
        rd_left[rd_tag] <= rd_req.atoms;
        rd_bank[rd_tag] <= rd_bank_in;
        rd_row[rd_tag]  <= rd_row_in;
        rd_col[rd_tag]  <= rd_req.col;
      end
      if (wr_fire) begin
        wr_live[wr_tag]   <= 1'b1;
        wr_left[wr_tag]   <= wr_req.atoms;
        wr_atoms[wr_tag]  <= wr_req.atoms;
        wr_full[wr_tag]   <= wr_req.full;
        wr_merge[wr_tag]  <= rcfg.ecc_enable ? wr_req.atoms & ~wr_req.full : '0;
        wr_staged[wr_tag] <= 1'b0;
        wr_bank[wr_tag]   <= wr_bank_in;
        wr_row[wr_tag]    <= wr_row_in;
        wr_col[wr_tag]    <= wr_req.col;
      end

      // staging
      for (int k = 0; k < STAGES_PER_PC; k++) begin
        case (stage_state[k])
          STAGE_MERGE: begin
            if (stage_merge[k] == '0 && stage_go[k]) stage_state[k] <= STAGE_READY;
          end
          STAGE_READY: begin
            if (col_write && col_cand.tag.stage == STAGE_IDX_WIDTH'(k) && col_cand.tag.last) begin
              stage_state[k] <= STAGE_DRAIN;
            end
          end
          STAGE_DRAIN: begin
            if (stage_go[k]) stage_state[k] <= STAGE_IDLE;
          end
          default: ;
        endcase
      end
      if (stg_load.valid) begin
        stage_state[stg_load.stage] <= STAGE_MERGE;
        stage_wdb[stg_load.stage] <= stg_load.wdb[TAG_WIDTH-1:0];
        stage_merge[stg_load.stage] <= stg_load.merge;
        wr_staged[stg_load.wdb[TAG_WIDTH-1:0]] <= 1'b1;
        wr_stage[stg_load.wdb[TAG_WIDTH-1:0]] <= stg_load.stage;
      end
    end
  end

  // entry order
`ifdef SCHED_INVARIANTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      precedes <= '0;
    end else begin
      if (rd_fire && !fwd.valid) begin
        for (int q = 0; q < NUM_REQS; q++) begin
          precedes[q][rd_tag] <= req_live[q];
          precedes[rd_tag][q] <= 1'b0;
        end
      end
      if (wr_fire) begin
        for (int q = 0; q < NUM_REQS; q++) begin
          precedes[q][NUM_TAGS+wr_tag] <= req_live[q] || (rd_fire && !fwd.valid && q == rd_tag);
          precedes[NUM_TAGS+wr_tag][q] <= 1'b0;
        end
      end
    end
  end
`else
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now      <= '0;
      rd_stamp <= '0;
      wr_stamp <= '0;
    end else begin
      now <= now + 1'b1;
      if (rd_fire && !fwd.valid) rd_stamp[rd_tag] <= now;
      if (wr_fire) wr_stamp[wr_tag] <= now;
    end
  end
`endif

  always_comb begin
    for (int k = 0; k < STAGES_PER_PC; k++) begin
      stg_idle[k]  = stage_state[k] == STAGE_IDLE;
      stg_ready[k] = stage_state[k] == STAGE_READY;
    end
  end

  // a WDB slot stays taken until its staging register has sent the data
  logic [NUM_TAGS-1:0] wdb_held;

  always_comb begin
    wdb_held = wr_live;
    for (int k = 0; k < STAGES_PER_PC; k++) begin
      if (stage_state[k] != STAGE_IDLE) wdb_held[stage_wdb[k]] = 1'b1;
    end
  end

  // banks of the requests that have not issued their last column command
  logic [NUM_BANKS-1:0] queued_expect;

  always_comb begin
    queued_expect = '0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (rd_live[t]) queued_expect[rd_bank[t]] = 1'b1;
      if (wr_live[t]) queued_expect[wr_bank[t]] = 1'b1;
    end
  end

  logic held_rd_valid;
  logic held_wr_valid;
  thb_rd_req_t held_rd_req;
  thb_wr_req_t held_wr_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_rd_valid <= 1'b0;
      held_wr_valid <= 1'b0;
      held_rd_req   <= '0;
      held_wr_req   <= '0;
    end else begin
      held_rd_valid <= rd_req_valid && !rd_req_ready;
      held_wr_valid <= wr_req_valid && !wr_req_ready;
      held_rd_req   <= rd_req;
      held_wr_req   <= wr_req;
    end
  end

`ifdef FORMAL
  // Requests use two rows and two line columns of each bank, so that lines meet often and the
  // solver reaches a useful depth.

  // front end, timing engine, packer and refresh manager as the unit contracts describe them
  always_comb begin
    if (rst_n) begin
      assume (rcfg.sched.wr_low < rcfg.sched.wr_high);
      assume (rcfg.sched.wr_high <= QUEUE_COUNT_WIDTH'(QUEUE_DEPTH));
      assume (rcfg.sched.wdb_high >= 1 && rcfg.sched.wdb_high <= WDB_COUNT_WIDTH'(WDB_DEPTH));
      assume (wdb_count <= WDB_COUNT_WIDTH'(WDB_DEPTH));

      if (held_rd_valid) assume (rd_req_valid && rd_req == held_rd_req);
      if (held_wr_valid) assume (wr_req_valid && wr_req == held_wr_req);
      if (rd_req_valid) begin
        assume (rd_req.pc == 1'b0);
        assume (rd_req.bank < MAX_BANK_WIDTH'(NUM_BANKS));
        assume (rd_req.row < MAX_ROW_WIDTH'(NUM_ROWS) && rd_req.col < LINE_COL_WIDTH'(NUM_COLS));
        assume (rd_req.atoms != '0);
        assume (rd_req.rob < ROB_IDX_WIDTH'(NUM_TAGS));
        assume (!rd_live[rd_tag]);
      end
      if (wr_req_valid) begin
        assume (wr_req.pc == 1'b0);
        assume (wr_req.bank < MAX_BANK_WIDTH'(NUM_BANKS));
        assume (wr_req.row < MAX_ROW_WIDTH'(NUM_ROWS) && wr_req.col < LINE_COL_WIDTH'(NUM_COLS));
        assume (wr_req.atoms != '0);
        assume ((wr_req.full & ~wr_req.atoms) == '0);
        assume (wr_req.wdb < WDB_IDX_WIDTH'(NUM_TAGS));
        assume (!wdb_held[wr_tag]);
      end

      for (int b = 0; b < NUM_BANKS; b++) begin
        if (act_soon[b]) assume (!bank_open[b]);
      end

      if (act_issue) begin
        assume (act_cand.valid);
        assume (!bank_open[act_cand.bank[BANK_WIDTH-1:0]]);
        assume (act_soon[act_cand.bank[BANK_WIDTH-1:0]]);
      end
      if (pre_issue) assume (pre_cand.valid);
      if (act_issue && pre_issue) assume (act_cand.bank != pre_cand.bank);
      if (col_issue) begin
        assume (col_cand.valid);
        assume (bank_open[col_bank] && bank_row[col_bank] == col_row);
        if (pre_issue) assume (pre_cand.bank != col_cand.bank);
      end

      if (maint_close) begin
        assume (ref_block[maint_bank]);
        assume (!(expect_valid && expect_bank == maint_bank));
        if (col_issue) assume (col_bank != maint_bank);
        if (act_issue) assume (act_cand.bank[BANK_WIDTH-1:0] != maint_bank);
      end
    end
  end

  // scheduler properties
  always_comb begin
    if (rst_n) begin
      if (fwd.valid) begin
        assert (fwd.wdb < WDB_IDX_WIDTH'(NUM_TAGS));
        assert (rd_fire && fwd.rob == rd_req.rob);
        assert (pred_valid && pred_write && fwd.wdb[TAG_WIDTH-1:0] == pred_tag);
        assert ((wr_full[pred_tag] & rd_req.atoms) == rd_req.atoms);
      end

      if (col_read) begin
        assert (rd_live[col_rob] && rd_left[col_rob][col_atom]);
        assert (col_cand.cmd == COL_RD || rd_ending[col_rob]);
      end
      if (col_rmw) begin
        assert (wr_live[col_wdb] && wr_staged[col_wdb]);
        assert (col_cand.tag.stage == wr_stage[col_wdb]);
        assert (stage_state[col_cand.tag.stage] == STAGE_MERGE);
        assert (stage_wdb[col_cand.tag.stage] == col_wdb);
        assert (stage_merge[col_cand.tag.stage][col_atom]);
        assert (col_cand.cmd == COL_RD);
      end
      if (col_write) begin
        assert (wr_live[col_wdb] && wr_staged[col_wdb] && wr_left[col_wdb][col_atom]);
        assert (col_cand.tag.stage == wr_stage[col_wdb]);
        assert (stage_state[col_cand.tag.stage] == STAGE_READY);
        assert (stage_wdb[col_cand.tag.stage] == col_wdb);
        assert (col_cand.tag.last == wr_ending[col_wdb]);
        assert (col_cand.cmd == COL_WR || wr_ending[col_wdb]);
      end
      if (col_issue) begin
        assert (col_cand.bank < MAX_BANK_WIDTH'(NUM_BANKS));
        assert (col_cand.row < MAX_ROW_WIDTH'(1 << ROW_WIDTH));
        assert (col_cand.tag.rob < ROB_IDX_WIDTH'(NUM_TAGS));
        assert (col_cand.tag.wdb < WDB_IDX_WIDTH'(NUM_TAGS));
        assert (col_read || col_rmw || col_write);
        assert (issue_live);
        assert (col_cand.tag.atom == col_atom);
        assert (bank_open[issue_bank] && bank_row[issue_bank] == issue_row);
        assert (col_bank == issue_bank && col_row == issue_row);
        assert (col_cand.col[ATOM_COL_WIDTH-1:1] == issue_col);
        assert (!(col_atom && issue_left[0]));
        assert (!older_pending);
      end
      if (expect_valid && col_issue) begin
        assert (col_write == expect_write && col_rmw == expect_rmw);
        assert ((col_read ? col_rob : col_wdb) == expect_tag && col_atom == expect_atom);
      end

      if (stg_load.valid) begin
        assert (stg_load.wdb < WDB_IDX_WIDTH'(NUM_TAGS));
        assert (stage_state[stg_load.stage] == STAGE_IDLE);
        assert (wr_live[stg_load.wdb[TAG_WIDTH-1:0]] && !wr_staged[stg_load.wdb[TAG_WIDTH-1:0]]);
        assert (stg_load.atoms == wr_atoms[stg_load.wdb[TAG_WIDTH-1:0]]);
        assert (stg_load.merge == wr_merge[stg_load.wdb[TAG_WIDTH-1:0]]);
      end

      if (pre_issue) assert (!(expect_valid && expect_bank == pre_cand.bank[BANK_WIDTH-1:0]));

      if (idle) assert (rd_live == '0 && wr_live == '0);
      assert (bank_queued == queued_expect);
    end
  end

`ifdef SCHED_INVARIANTS
  // Strengthening invariants for the induction step. They tie the queues, the order matrices, the
  // column candidate and the counters to the table above, reading the scheduler's state through
  // hierarchical names. The bounded task leaves them out, because they slow its deeper steps.
  logic [      QUEUE_DEPTH-1:0]                      rdq_valid;
  logic [      QUEUE_DEPTH-1:0]                      rdq_live;
  logic [      QUEUE_DEPTH-1:0]                      rdq_tail;
  logic [      QUEUE_DEPTH-1:0]                      rdq_wait;
  logic [      QUEUE_DEPTH-1:0]                      rdq_pred_write;
  logic [      QUEUE_DEPTH-1:0][    QUEUE_WIDTH-1:0] rdq_pred_index;
  logic [      QUEUE_DEPTH-1:0][  ROB_IDX_WIDTH-1:0] rdq_slot;
  logic [      QUEUE_DEPTH-1:0][     BANK_WIDTH-1:0] rdq_bank;
  logic [      QUEUE_DEPTH-1:0][      ROW_WIDTH-1:0] rdq_row;
  logic [      QUEUE_DEPTH-1:0][ LINE_COL_WIDTH-1:0] rdq_col;
  logic [      QUEUE_DEPTH-1:0][ ATOMS_PER_LINE-1:0] rdq_left;
  logic [      QUEUE_DEPTH-1:0][    QUEUE_DEPTH-1:0] rdq_older;
  logic [      QUEUE_DEPTH-1:0]                      wrq_valid;
  logic [      QUEUE_DEPTH-1:0]                      wrq_live;
  logic [      QUEUE_DEPTH-1:0]                      wrq_tail;
  logic [      QUEUE_DEPTH-1:0]                      wrq_wait;
  logic [      QUEUE_DEPTH-1:0]                      wrq_pred_write;
  logic [      QUEUE_DEPTH-1:0][    QUEUE_WIDTH-1:0] wrq_pred_index;
  logic [      QUEUE_DEPTH-1:0][  WDB_IDX_WIDTH-1:0] wrq_slot;
  logic [      QUEUE_DEPTH-1:0][     BANK_WIDTH-1:0] wrq_bank;
  logic [      QUEUE_DEPTH-1:0][      ROW_WIDTH-1:0] wrq_row;
  logic [      QUEUE_DEPTH-1:0][ LINE_COL_WIDTH-1:0] wrq_col;
  logic [      QUEUE_DEPTH-1:0][ ATOMS_PER_LINE-1:0] wrq_left;
  logic [      QUEUE_DEPTH-1:0][ ATOMS_PER_LINE-1:0] wrq_atoms;
  logic [      QUEUE_DEPTH-1:0][ ATOMS_PER_LINE-1:0] wrq_full;
  logic [      QUEUE_DEPTH-1:0][ ATOMS_PER_LINE-1:0] wrq_rmw;
  logic [      QUEUE_DEPTH-1:0]                      wrq_staged;
  logic [      QUEUE_DEPTH-1:0][STAGE_IDX_WIDTH-1:0] wrq_stage;
  logic [      QUEUE_DEPTH-1:0][    QUEUE_DEPTH-1:0] wrq_older;
  logic [      QUEUE_DEPTH-1:0][    QUEUE_DEPTH-1:0] write_first;
  logic [QUEUE_COUNT_WIDTH-1:0]                      rd_count;
  logic [QUEUE_COUNT_WIDTH-1:0]                      wr_count;
  logic                                              rd_ready_q;
  logic                                              wr_ready_q;
  logic                                              last_valid;
  logic                                              last_write;
  logic                                              last_done;
  logic [      QUEUE_WIDTH-1:0]                      last_index;
  logic                                              last_atom;
  logic                                              last_rmw;

  assign rdq_valid = u_sched.u_queues.u_rdq.valid_q;
  assign rdq_live = u_sched.u_queues.u_rdq.live;
  assign rdq_tail = u_sched.u_queues.u_rdq.tail_q;
  assign rdq_wait = u_sched.u_queues.u_rdq.wait_q;
  assign rdq_pred_write = u_sched.u_queues.u_rdq.pred_write_q;
  assign rdq_pred_index = u_sched.u_queues.u_rdq.pred_index_q;
  assign rdq_slot = u_sched.u_queues.u_rdq.slot_q;
  assign rdq_bank = u_sched.u_queues.u_rdq.bank_q;
  assign rdq_row = u_sched.u_queues.u_rdq.row_q;
  assign rdq_col = u_sched.u_queues.u_rdq.col_q;
  assign rdq_left = u_sched.u_queues.u_rdq.left_q;
  assign rdq_older = u_sched.u_queues.u_rdq.older;
  assign wrq_valid = u_sched.u_queues.u_wrq.valid_q;
  assign wrq_live = u_sched.u_queues.u_wrq.live;
  assign wrq_tail = u_sched.u_queues.u_wrq.tail_q;
  assign wrq_wait = u_sched.u_queues.u_wrq.wait_q;
  assign wrq_pred_write = u_sched.u_queues.u_wrq.pred_write_q;
  assign wrq_pred_index = u_sched.u_queues.u_wrq.pred_index_q;
  assign wrq_slot = u_sched.u_queues.u_wrq.slot_q;
  assign wrq_bank = u_sched.u_queues.u_wrq.bank_q;
  assign wrq_row = u_sched.u_queues.u_wrq.row_q;
  assign wrq_col = u_sched.u_queues.u_wrq.col_q;
  assign wrq_left = u_sched.u_queues.u_wrq.left_q;
  assign wrq_atoms = u_sched.u_queues.u_wrq.atoms_q;
  assign wrq_full = u_sched.u_queues.u_wrq.full_q;
  assign wrq_rmw = u_sched.u_queues.u_wrq.rmw_q;
  assign wrq_staged = u_sched.u_queues.u_wrq.staged_q;
  assign wrq_stage = u_sched.u_queues.u_wrq.stage_q;
  assign wrq_older = u_sched.u_queues.u_wrq.older;
  assign write_first = u_sched.u_queues.u_cross.write_first_q;
  assign rd_count = u_sched.u_insert.rd_count_q;
  assign wr_count = u_sched.u_insert.wr_count_q;
  assign rd_ready_q = u_sched.u_insert.rd_ready_q;
  assign wr_ready_q = u_sched.u_insert.wr_ready_q;
  assign last_valid = u_sched.last_valid;
  assign last_write = u_sched.last_write;
  assign last_done = u_sched.last_done;
  assign last_index = u_sched.last_index;
  assign last_atom = u_sched.last_atom;
  assign last_rmw = u_sched.last_rmw;

  // column candidate register
  logic                               cand_valid;
  logic                               cand_write;
  logic         [    QUEUE_WIDTH-1:0] cand_index;
  thb_col_cmd_e                       cand_cmd;
  logic         [     BANK_WIDTH-1:0] cand_bank;
  logic         [      ROW_WIDTH-1:0] cand_row;
  logic         [ LINE_COL_WIDTH-1:0] cand_col;
  logic                               cand_atom;
  logic                               cand_first;
  logic                               cand_last;
  logic                               cand_more;
  logic                               cand_completes;
  logic                               cand_rmw;
  logic                               cand_precharge;
  logic         [STAGE_IDX_WIDTH-1:0] cand_stage;
  logic         [  ROB_IDX_WIDTH-1:0] cand_slot;

  assign cand_valid = u_sched.u_pick.col_q.valid;
  assign cand_write = u_sched.u_pick.col_q.write;
  assign cand_index = u_sched.u_pick.col_q.index;
  assign cand_cmd = u_sched.u_pick.col_q.cmd;
  assign cand_bank = u_sched.u_pick.col_q.bank;
  assign cand_row = u_sched.u_pick.col_q.row;
  assign cand_col = u_sched.u_pick.col_q.col;
  assign cand_atom = u_sched.u_pick.col_q.atom;
  assign cand_first = u_sched.u_pick.col_q.first;
  assign cand_last = u_sched.u_pick.col_q.last;
  assign cand_more = u_sched.u_pick.col_q.more;
  assign cand_completes = u_sched.u_pick.col_q.completes;
  assign cand_rmw = u_sched.u_pick.col_q.rmw;
  assign cand_precharge = u_sched.u_pick.col_q.precharge;
  assign cand_stage = u_sched.u_pick.col_q.stage;
  assign cand_slot = u_sched.u_pick.col_q.slot;

  // request of each entry, and the atom whose issue the queue applies in this cycle
  logic [QUEUE_DEPTH-1:0][NUM_REQS-1:0] rdq_req;
  logic [QUEUE_DEPTH-1:0][NUM_REQS-1:0] wrq_req;
  logic [QUEUE_DEPTH-1:0][ATOMS_PER_LINE-1:0] rdq_issuing;
  logic [QUEUE_DEPTH-1:0][ATOMS_PER_LINE-1:0] wrq_issuing;
  logic [QUEUE_DEPTH-1:0][ATOMS_PER_LINE-1:0] wrq_rmw_issuing;
  logic [QUEUE_DEPTH-1:0] rdq_done;
  logic [QUEUE_DEPTH-1:0] wrq_done;
  logic [NUM_TAGS-1:0] rd_queued;
  logic [NUM_TAGS-1:0] wr_queued;

  always_comb begin
    rd_queued = '0;
    wr_queued = '0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      rdq_req[e] = '0;
      rdq_req[e][rdq_slot[e][TAG_WIDTH-1:0]] = 1'b1;
      wrq_req[e] = '0;
      wrq_req[e][NUM_TAGS+wrq_slot[e][TAG_WIDTH-1:0]] = 1'b1;
      rdq_issuing[e] = '0;
      wrq_issuing[e] = '0;
      wrq_rmw_issuing[e] = '0;
      if (last_valid && last_index == QUEUE_WIDTH'(e)) begin
        if (!last_write) rdq_issuing[e][last_atom] = 1'b1;
        if (last_write && !last_rmw) wrq_issuing[e][last_atom] = 1'b1;
        if (last_write && last_rmw) wrq_rmw_issuing[e][last_atom] = 1'b1;
      end
      rdq_done[e] = last_done && !last_write && last_index == QUEUE_WIDTH'(e);
      if (rdq_live[e]) rd_queued[rdq_slot[e][TAG_WIDTH-1:0]] = 1'b1;
      if (wrq_live[e]) wr_queued[wrq_slot[e][TAG_WIDTH-1:0]] = 1'b1;
      wrq_done[e] = last_done && last_write && last_index == QUEUE_WIDTH'(e);
    end
  end

  // requests of each entry's line, older and younger than it
  logic [QUEUE_DEPTH-1:0][NUM_REQS-1:0] rdq_line_older;
  logic [QUEUE_DEPTH-1:0][NUM_REQS-1:0] rdq_line_younger;
  logic [QUEUE_DEPTH-1:0][NUM_REQS-1:0] wrq_line_older;
  logic [QUEUE_DEPTH-1:0][NUM_REQS-1:0] wrq_line_younger;
  logic [QUEUE_DEPTH-1:0][NUM_REQS-1:0] rdq_pred_req;
  logic [QUEUE_DEPTH-1:0][NUM_REQS-1:0] wrq_pred_req;
  logic [QUEUE_DEPTH-1:0] rdq_pred_live;
  logic [QUEUE_DEPTH-1:0] wrq_pred_live;
  logic [QUEUE_DEPTH-1:0] rdq_pred_done;
  logic [QUEUE_DEPTH-1:0] wrq_pred_done;

  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      for (int q = 0; q < NUM_REQS; q++) begin
        rdq_line_older[e][q] = req_live[q] && req_bank[q] == rdq_bank[e]
            && req_row[q] == rdq_row[e] && req_col[q] == rdq_col[e]
            && (precedes[q] & rdq_req[e]) != '0;
        rdq_line_younger[e][q] = req_live[q] && req_bank[q] == rdq_bank[e]
            && req_row[q] == rdq_row[e] && req_col[q] == rdq_col[e]
            && (precedes[q] & rdq_req[e]) == '0 && rdq_req[e][q] == 1'b0;
        wrq_line_older[e][q] = req_live[q] && req_bank[q] == wrq_bank[e]
            && req_row[q] == wrq_row[e] && req_col[q] == wrq_col[e]
            && (precedes[q] & wrq_req[e]) != '0;
        wrq_line_younger[e][q] = req_live[q] && req_bank[q] == wrq_bank[e]
            && req_row[q] == wrq_row[e] && req_col[q] == wrq_col[e]
            && (precedes[q] & wrq_req[e]) == '0 && wrq_req[e][q] == 1'b0;
      end
      rdq_pred_req[e] = rdq_pred_write[e] ? wrq_req[rdq_pred_index[e]] : rdq_req[rdq_pred_index[e]];
      rdq_pred_live[e] = rdq_pred_write[e] ? wrq_live[rdq_pred_index[e]]
                                           : rdq_live[rdq_pred_index[e]];
      rdq_pred_done[e] = rdq_pred_write[e] ? wrq_done[rdq_pred_index[e]]
                                           : rdq_done[rdq_pred_index[e]];
      wrq_pred_req[e] = wrq_pred_write[e] ? wrq_req[wrq_pred_index[e]] : rdq_req[wrq_pred_index[e]];
      wrq_pred_live[e] = wrq_pred_write[e] ? wrq_live[wrq_pred_index[e]]
                                           : rdq_live[wrq_pred_index[e]];
      wrq_pred_done[e] = wrq_pred_write[e] ? wrq_done[wrq_pred_index[e]]
                                           : rdq_done[wrq_pred_index[e]];
    end
  end

  // a started line has no older request to its line
  logic expect_older;

  always_comb begin
    expect_older = 1'b0;
    for (int q = 0; q < NUM_REQS; q++) begin
      if (req_live[q] && req_bank[q] == req_bank[{expect_write || expect_rmw, expect_tag}]
          && req_row[q] == req_row[{expect_write || expect_rmw, expect_tag}]
          && req_col[q] == req_col[{expect_write || expect_rmw, expect_tag}]
          && precedes[q][{expect_write || expect_rmw, expect_tag}]) begin
        expect_older = 1'b1;
      end
    end
  end

  // requests older than the predecessor, which may be pending as well
  function automatic logic [NUM_REQS-1:0] older_than(
      input logic [NUM_REQS-1:0] request, input logic [NUM_REQS-1:0][NUM_REQS-1:0] order);
    older_than = '0;
    for (int q = 0; q < NUM_REQS; q++) older_than[q] = (order[q] & request) != '0;
  endfunction

  always_comb begin
    if (rst_n) begin
      // entry order is a total order over the pending requests
      for (int a = 0; a < NUM_REQS; a++) begin
        assert (!precedes[a][a]);
        for (int b = 0; b < NUM_REQS; b++) begin
          if (a != b && req_live[a] && req_live[b]) begin
            assert (precedes[a][b] != precedes[b][a]);
            if (precedes[a][b]) assert ((precedes[b] & req_live & ~precedes[a]) == '0);
          end
        end
      end

      // pending requests of the table
      for (int q = 0; q < NUM_REQS; q++) begin
        if (req_live[q]) begin
          assert (req_row[q] < ROW_WIDTH'(NUM_ROWS) && req_col[q] < LINE_COL_WIDTH'(NUM_COLS));
        end
      end
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (rd_live[t]) assert (rd_left[t] != '0);
        if (wr_live[t]) begin
          assert (wr_left[t] != '0 && (wr_left[t] & ~wr_atoms[t]) == '0);
          assert ((wr_full[t] & ~wr_atoms[t]) == '0);
          assert (wr_merge[t] == (rcfg.ecc_enable ? wr_atoms[t] & ~wr_full[t] : '0));
          if (!wr_staged[t]) assert (wr_left[t] == wr_atoms[t]);
          if (wr_staged[t]) begin
            assert (wr_stage[t] < STAGE_IDX_WIDTH'(STAGES_PER_PC));
            assert (stage_state[wr_stage[t]] == STAGE_MERGE
                    || stage_state[wr_stage[t]] == STAGE_READY);
            assert (stage_wdb[wr_stage[t]] == TAG_WIDTH'(t));
            if (stage_state[wr_stage[t]] == STAGE_MERGE) begin
              assert (wr_left[t] == wr_atoms[t]);
              assert ((stage_merge[wr_stage[t]] & ~wr_merge[t]) == '0);
            end else begin
              assert (stage_merge[wr_stage[t]] == '0);
            end
          end
        end
        assert (rd_live[t] == rd_queued[t] && wr_live[t] == wr_queued[t]);
      end
      if (stg_load.valid) assert (stg_load.stage < STAGE_IDX_WIDTH'(STAGES_PER_PC));
      for (int k = 0; k < STAGES_PER_PC; k++) begin
        if (stage_state[k] == STAGE_MERGE || stage_state[k] == STAGE_READY) begin
          assert (wr_live[stage_wdb[k]] && wr_staged[stage_wdb[k]]);
          assert (wr_stage[stage_wdb[k]] == STAGE_IDX_WIDTH'(k));
        end
      end

      // queue entries against the table
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (rdq_live[e]) begin
          assert (rdq_slot[e] < ROB_IDX_WIDTH'(NUM_TAGS));
          assert (rd_bank[rdq_slot[e]] == rdq_bank[e] && rd_row[rdq_slot[e]] == rdq_row[e]);
          assert (rd_col[rdq_slot[e]] == rdq_col[e]);
          assert (rd_left[rdq_slot[e]] == (rdq_left[e] & ~rdq_issuing[e]));
          assert (rdq_wait[e] || rdq_line_older[e] == '0);
          if (rdq_wait[e]) begin
            assert (rdq_pred_live[e] || rdq_pred_done[e]);
            if (rdq_pred_live[e]) begin
              assert ((rdq_pred_req[e] & rdq_line_older[e]) != '0);
              assert ((rdq_line_older[e] & ~rdq_pred_req[e] & ~older_than(
                  rdq_pred_req[e], precedes
              )) == '0);
            end else begin
              assert (rdq_line_older[e] == '0);
            end
          end
          assert (rdq_tail[e] == (rdq_line_younger[e] == '0));
        end
        if (wrq_live[e]) begin
          assert (wrq_slot[e] < WDB_IDX_WIDTH'(NUM_TAGS));
          assert (wr_bank[wrq_slot[e]] == wrq_bank[e] && wr_row[wrq_slot[e]] == wrq_row[e]);
          assert (wr_col[wrq_slot[e]] == wrq_col[e]);
          assert (wr_left[wrq_slot[e]] == (wrq_left[e] & ~wrq_issuing[e]));
          assert (wr_atoms[wrq_slot[e]] == wrq_atoms[e] && wr_full[wrq_slot[e]] == wrq_full[e]);
          if (stg_load.valid && stg_load.wdb[TAG_WIDTH-1:0] == wrq_slot[e][TAG_WIDTH-1:0]) begin
            assert (wrq_staged[e] && !wr_staged[wrq_slot[e]]);
            assert (wrq_stage[e] == stg_load.stage && wrq_rmw[e] == stg_load.merge);
          end else if (wr_staged[wrq_slot[e]]) begin
            assert (wrq_staged[e] && wrq_stage[e] == wr_stage[wrq_slot[e]]);
            assert (stage_merge[wrq_stage[e]] == (wrq_rmw[e] & ~wrq_rmw_issuing[e]));
          end else begin
            assert (!wrq_staged[e] && wrq_rmw[e] == '0);
          end
          if (wrq_staged[e]) assert (!wrq_wait[e]);
          assert (wrq_wait[e] || wrq_line_older[e] == '0);
          if (wrq_wait[e]) begin
            assert (wrq_pred_live[e] || wrq_pred_done[e]);
            if (wrq_pred_live[e]) begin
              assert ((wrq_pred_req[e] & wrq_line_older[e]) != '0);
              assert ((wrq_line_older[e] & ~wrq_pred_req[e] & ~older_than(
                  wrq_pred_req[e], precedes
              )) == '0);
            end else begin
              assert (wrq_line_older[e] == '0);
            end
          end
          assert (wrq_tail[e] == (wrq_line_younger[e] == '0));
        end
        for (int f = 0; f < QUEUE_DEPTH; f++) begin
          if (e != f && rdq_live[e] && rdq_live[f]) begin
            assert (rdq_slot[e] != rdq_slot[f]);
            assert (rdq_older[e][f] == ((precedes[rdq_slot[e]] & rdq_req[f]) != '0));
          end
          if (e != f && wrq_live[e] && wrq_live[f]) begin
            assert (wrq_slot[e] != wrq_slot[f]);
            assert (wrq_older[e][f] == ((precedes[NUM_TAGS+wrq_slot[e]] & wrq_req[f]) != '0));
          end
          if (rdq_live[e] && wrq_live[f]) begin
            assert (write_first[e][f] == ((precedes[NUM_TAGS+wrq_slot[f]] & rdq_req[e]) != '0));
          end
        end
      end

      // counters against occupancy
      assert (rd_count == QUEUE_COUNT_WIDTH'($countones(rdq_valid)));
      assert (wr_count == QUEUE_COUNT_WIDTH'($countones(wrq_valid)));
      assert (!rd_ready_q || rd_count < QUEUE_COUNT_WIDTH'(QUEUE_DEPTH));
      assert (!wr_ready_q || wr_count < QUEUE_COUNT_WIDTH'(QUEUE_DEPTH));
      if (last_done) assert (last_write ? wrq_valid[last_index] : rdq_valid[last_index]);

      // the column candidate belongs to a pending entry and shows its next atom
      if (cand_valid) begin
        assert (cand_last == !cand_more && cand_completes == (cand_last && !cand_rmw));
        assert (cand_first || (cand_atom && cand_last));
        assert (!cand_rmw || (cand_write && !cand_precharge));
        assert (cand_cmd == (cand_write && !cand_rmw
                             ? (cand_last && cand_precharge ? COL_WRA : COL_WR)
                             : (cand_last && cand_precharge && !cand_rmw ? COL_RDA : COL_RD)));
        if (cand_write) begin
          assert (wrq_live[cand_index] && wrq_staged[cand_index]);
          assert (cand_slot == ROB_IDX_WIDTH'(wrq_slot[cand_index]));
          assert (cand_bank == wrq_bank[cand_index] && cand_row == wrq_row[cand_index]);
          assert (cand_col == wrq_col[cand_index] && cand_stage == wrq_stage[cand_index]);
          assert (wr_staged[cand_slot[TAG_WIDTH-1:0]]);
          assert (stage_state[cand_stage] == (cand_rmw ? STAGE_MERGE : STAGE_READY));
          if (cand_first) begin
            assert ((cand_rmw ? stage_merge[cand_stage] : wr_left[cand_slot[TAG_WIDTH-1:0]]) != '0);
            assert (cand_more == &(cand_rmw ? stage_merge[cand_stage]
                                            : wr_left[cand_slot[TAG_WIDTH-1:0]]));
            assert (cand_atom == !(cand_rmw ? stage_merge[cand_stage][0]
                                            : wr_left[cand_slot[TAG_WIDTH-1:0]][0]));
            assert (wrq_line_older[cand_index] == '0);
          end
        end else begin
          assert (rdq_live[cand_index]);
          assert (cand_slot == rdq_slot[cand_index]);
          assert (cand_bank == rdq_bank[cand_index] && cand_row == rdq_row[cand_index]);
          assert (cand_col == rdq_col[cand_index]);
          if (cand_first) begin
            assert (cand_more == &rd_left[cand_slot[TAG_WIDTH-1:0]]);
            assert (cand_atom == !rd_left[cand_slot[TAG_WIDTH-1:0]][0]);
            assert (rdq_line_older[cand_index] == '0);
          end
        end
      end
      assert (expect_valid == (cand_valid && !cand_first));
      if (expect_valid) begin
        assert (expect_write == (cand_write && !cand_rmw) && expect_rmw == cand_rmw);
        assert (expect_tag == cand_slot[TAG_WIDTH-1:0] && expect_atom == cand_atom);
        assert (expect_bank == cand_bank);
        assert ((cand_rmw ? stage_merge[cand_stage] : req_left[{cand_write, expect_tag}])
                == ATOMS_PER_LINE'(2));
        assert (!expect_older);
      end
    end
  end
`endif

  // reachability of the checked cases
  always_comb begin
    if (rst_n) begin
      cover (fwd.valid);
      cover (col_read && rd_ending[col_rob] && expect_valid);
      cover (col_rmw);
      cover (col_write && wr_ending[col_wdb]);
      cover (maint_close && col_cand.valid);
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  forward_of_youngest_full_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    fwd.valid |-> fwd.wdb < WDB_IDX_WIDTH'(NUM_TAGS) && rd_fire && fwd.rob == rd_req.rob
        && pred_valid && pred_write
        && fwd.wdb[TAG_WIDTH-1:0] == pred_tag
        && (wr_full[pred_tag] & rd_req.atoms) == rd_req.atoms);

  read_atom_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_read |-> rd_live[col_rob] && rd_left[col_rob][col_atom]
        && (col_cand.cmd == COL_RD || rd_ending[col_rob]));

  rmw_read_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_rmw |-> wr_live[col_wdb] && wr_staged[col_wdb] && col_cand.tag.stage == wr_stage[col_wdb]
        && stage_state[col_cand.tag.stage] == STAGE_MERGE
        && stage_wdb[col_cand.tag.stage] == col_wdb
        && stage_merge[col_cand.tag.stage][col_atom] && col_cand.cmd == COL_RD);

  write_atom_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_write |-> wr_live[col_wdb] && wr_staged[col_wdb] && wr_left[col_wdb][col_atom]
        && col_cand.tag.stage == wr_stage[col_wdb] && stage_state[col_cand.tag.stage] == STAGE_READY
        && stage_wdb[col_cand.tag.stage] == col_wdb && col_cand.tag.last == wr_ending[col_wdb]
        && (col_cand.cmd == COL_WR || wr_ending[col_wdb]));

  column_of_own_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_issue |-> (col_read || col_rmw || col_write) && issue_live && col_cand.tag.atom == col_atom
        && col_bank == issue_bank && col_row == issue_row
        && col_cand.col[ATOM_COL_WIDTH-1:1] == issue_col && !(col_atom && issue_left[0]));

  column_fields_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_issue |-> col_cand.bank < MAX_BANK_WIDTH'(NUM_BANKS)
        && col_cand.row < MAX_ROW_WIDTH'(1 << ROW_WIDTH)
        && col_cand.tag.rob < ROB_IDX_WIDTH'(NUM_TAGS)
        && col_cand.tag.wdb < WDB_IDX_WIDTH'(NUM_TAGS));

  column_to_open_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_issue |-> bank_open[issue_bank] && bank_row[issue_bank] == issue_row);

  line_order :
  assert property (@(posedge clk) disable iff (!rst_n) col_issue |-> !older_pending);

  line_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
    expect_valid && col_issue |-> col_write == expect_write && col_rmw == expect_rmw
        && (col_read ? col_rob : col_wdb) == expect_tag && col_atom == expect_atom);

  load_idle_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    stg_load.valid |-> stg_load.wdb < WDB_IDX_WIDTH'(NUM_TAGS)
        && stage_state[stg_load.stage] == STAGE_IDLE
        && wr_live[stg_load.wdb[TAG_WIDTH-1:0]] && !wr_staged[stg_load.wdb[TAG_WIDTH-1:0]]
        && stg_load.atoms == wr_atoms[stg_load.wdb[TAG_WIDTH-1:0]]
        && stg_load.merge == wr_merge[stg_load.wdb[TAG_WIDTH-1:0]]);

  no_precharge_in_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    pre_issue |-> !(expect_valid && expect_bank == pre_cand.bank[BANK_WIDTH-1:0]));

  idle_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> rd_live == '0 && wr_live == '0);

  queued_banks_exact :
  assert property (@(posedge clk) disable iff (!rst_n) bank_queued == queued_expect);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
