module thb_sched_formal
  import thb_pkg::*;
#(
    localparam int unsigned NUM_BANKS = 4,
    localparam int unsigned BANK_WIDTH = 2,
    localparam int unsigned QUEUE_DEPTH = 8,
    localparam int unsigned ROW_WIDTH = 12,
    localparam int unsigned NUM_TAGS = 8,
    localparam int unsigned TAG_WIDTH = 3,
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
  logic   [  ORDER_WIDTH-1:0]                      now;
  logic   [     NUM_TAGS-1:0]                      rd_live;
  logic   [     NUM_TAGS-1:0][ ATOMS_PER_LINE-1:0] rd_left;
  logic   [     NUM_TAGS-1:0][     BANK_WIDTH-1:0] rd_bank;
  logic   [     NUM_TAGS-1:0][      ROW_WIDTH-1:0] rd_row;
  logic   [     NUM_TAGS-1:0][ LINE_COL_WIDTH-1:0] rd_col;
  logic   [     NUM_TAGS-1:0][    ORDER_WIDTH-1:0] rd_stamp;
  logic   [     NUM_TAGS-1:0]                      wr_live;
  logic   [     NUM_TAGS-1:0][ ATOMS_PER_LINE-1:0] wr_left;
  logic   [     NUM_TAGS-1:0][ ATOMS_PER_LINE-1:0] wr_atoms;
  logic   [     NUM_TAGS-1:0][ ATOMS_PER_LINE-1:0] wr_full;
  logic   [     NUM_TAGS-1:0][ ATOMS_PER_LINE-1:0] wr_merge;
  logic   [     NUM_TAGS-1:0]                      wr_staged;
  logic   [     NUM_TAGS-1:0][STAGE_IDX_WIDTH-1:0] wr_stage;
  logic   [     NUM_TAGS-1:0][     BANK_WIDTH-1:0] wr_bank;
  logic   [     NUM_TAGS-1:0][      ROW_WIDTH-1:0] wr_row;
  logic   [     NUM_TAGS-1:0][ LINE_COL_WIDTH-1:0] wr_col;
  logic   [     NUM_TAGS-1:0][    ORDER_WIDTH-1:0] wr_stamp;

  // staging registers
  stage_e [STAGES_PER_PC-1:0]                      stage_state;
  logic   [STAGES_PER_PC-1:0][      TAG_WIDTH-1:0] stage_wdb;
  logic   [STAGES_PER_PC-1:0][ ATOMS_PER_LINE-1:0] stage_merge;

  // second command of a started line
  logic                                            expect_valid;
  logic                                            expect_write;
  logic                                            expect_rmw;
  logic   [    TAG_WIDTH-1:0]                      expect_tag;
  logic                                            expect_atom;
  logic   [   BANK_WIDTH-1:0]                      expect_bank;

  logic                                            rd_fire;
  logic                                            wr_fire;
  logic   [    TAG_WIDTH-1:0]                      rd_tag;
  logic   [    TAG_WIDTH-1:0]                      wr_tag;
  logic   [   BANK_WIDTH-1:0]                      rd_bank_in;
  logic   [   BANK_WIDTH-1:0]                      wr_bank_in;
  logic   [    ROW_WIDTH-1:0]                      rd_row_in;
  logic   [    ROW_WIDTH-1:0]                      wr_row_in;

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

  logic [ATOMS_PER_LINE-1:0] issue_rest;
  logic                      line_started;

  assign issue_rest   = issue_left & ~(ATOMS_PER_LINE'(1) << col_atom);
  assign line_started = col_issue && issue_rest != '0;

  // monitor state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now          <= '0;
      rd_live      <= '0;
      rd_left      <= '0;
      rd_bank      <= '0;
      rd_row       <= '0;
      rd_col       <= '0;
      rd_stamp     <= '0;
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
      wr_stamp     <= '0;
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
      now <= now + 1'b1;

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
        rd_live[rd_tag]  <= 1'b1;
        rd_left[rd_tag]  <= rd_req.atoms;
        rd_bank[rd_tag]  <= rd_bank_in;
        rd_row[rd_tag]   <= rd_row_in;
        rd_col[rd_tag]   <= rd_req.col;
        rd_stamp[rd_tag] <= now;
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
        wr_stamp[wr_tag]  <= now;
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
