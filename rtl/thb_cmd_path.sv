module thb_cmd_path
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT,
    parameter type phy_req_t = thb_phy_req_t,
    parameter type phy_rsp_t = thb_phy_rsp_t
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  thb_rcfg_t                                                 rcfg,
    input  logic                                                      dram_rst_n,
    input  logic                                                      init_cke,
    input  thb_row_cand_t [ NUM_ROW_CAND-1:0]                         row_cand,
    input  thb_col_cand_t [ NUM_COL_CAND-1:0]                         col_cand,
    input  logic          [ NUM_ROW_CAND-1:0][         NUM_SLOTS-1:0] row_ok,
    input  logic          [ NUM_COL_CAND-1:0][         NUM_SLOTS-1:0] col_ok,
    input  logic          [     NUM_CAND-1:0][          NUM_CAND-1:0] pair_cross,
    input  logic          [ NUM_ROW_CAND-1:0][      NUM_COL_CAND-1:0] pair_same,
    output logic          [ NUM_ROW_CAND-1:0]                         row_issue,
    output logic          [ NUM_COL_CAND-1:0]                         col_issue,
    output thb_row_slot_t [    NUM_SLOTS-1:0]                         issue_row,
    output thb_col_slot_t [    NUM_SLOTS-1:0]                         issue_col,
    output phy_req_t                                                  phy_req,
    input  phy_rsp_t                                                  phy_rsp,
    input  thb_stg_load_t [       NUM_PC-1:0]                         stg_load,
    output logic          [       NUM_PC-1:0][     STAGES_PER_PC-1:0] stg_idle,
    output logic          [       NUM_PC-1:0][     STAGES_PER_PC-1:0] stg_ready,
    output logic                                                      wdb_rd_valid,
    output logic          [WDB_IDX_WIDTH-1:0]                         wdb_rd_slot,
    input  logic                                                      wdb_rd_ready,
    input  logic                                                      wdb_rd_data_valid,
    input  thb_wdb_line_t                                             wdb_rd_data,
    output logic                                                      wdb_release_valid,
    output logic          [WDB_IDX_WIDTH-1:0]                         wdb_release_slot,
    output thb_rd_line_t  [       NUM_PC-1:0]                         rd_line,
    output logic          [       NUM_PC-1:0]                         dec_in_valid,
    output thb_atom_t     [       NUM_PC-1:0]                         dec_in,
    output thb_dec_tag_t  [       NUM_PC-1:0]                         dec_in_tag,
    input  logic          [       NUM_PC-1:0]                         dec_out_valid,
    input  thb_atom_t     [       NUM_PC-1:0]                         dec_out,
    input  thb_dec_tag_t  [       NUM_PC-1:0]                         dec_out_tag,
    input  logic          [       NUM_PC-1:0][CODEWORDS_PER_ATOM-1:0] dec_out_ce,
    input  logic          [       NUM_PC-1:0][CODEWORDS_PER_ATOM-1:0] dec_out_ue,
    output logic          [       NUM_PC-1:0][        ATOM_WIDTH-1:0] enc_data,
    output logic          [       NUM_PC-1:0][CODEWORDS_PER_ATOM-1:0] enc_poison,
    input  logic          [       NUM_PC-1:0][  ATOM_CHECK_WIDTH-1:0] enc_check,
    output thb_rmw_err_t  [       NUM_PC-1:0]                         rmw_err,
    output logic          [       NUM_PC-1:0]                         phy_err,
    output logic                                                      idle
);

  localparam int unsigned TAG_DEPTH = 32;
  localparam int unsigned FETCH_SOURCES = NUM_PC << STAGE_IDX_WIDTH;
  localparam int unsigned FETCH_IDX_WIDTH = $clog2(FETCH_SOURCES);

  // an RMW error takes its address from the read tag, so the staging address
  // is not needed here
  logic unused_inputs;
  assign unused_inputs = ^{rcfg, phy_rsp, dec_out_ce, stg_load};

  function automatic logic is_read(input thb_col_cmd_e cmd);
    return cmd == COL_RD || cmd == COL_RDA;
  endfunction

  function automatic logic is_write(input thb_col_cmd_e cmd);
    return cmd == COL_WR || cmd == COL_WRA;
  endfunction

  logic [      NUM_PC-1:0] rd_room;
  logic [NUM_COL_CAND-1:0] col_in_slot1;

  // slot packing
  thb_cmd_pack u_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .row_cand    (row_cand),
      .col_cand    (col_cand),
      .row_ok      (row_ok),
      .col_ok      (col_ok),
      .pair_cross  (pair_cross),
      .pair_same   (pair_same),
      .rd_room     (rd_room),
      .row_issue   (row_issue),
      .col_issue   (col_issue),
      .col_in_slot1(col_in_slot1),
      .issue_row   (issue_row),
      .issue_col   (issue_col)
  );

  // issued reads and writes per PC
  logic         [NUM_PC-1:0]                   rd_push;
  thb_dec_tag_t [NUM_PC-1:0]                   rd_push_tag;
  logic         [NUM_PC-1:0]                   wr_issue;
  logic         [NUM_PC-1:0]                   wr_slot;
  thb_col_tag_t [NUM_PC-1:0]                   wr_tag;
  logic         [NUM_PC-1:0][NUM_COL_CAND-1:0] rd_hits;
  logic         [NUM_PC-1:0][NUM_COL_CAND-1:0] wr_hits;
  logic                                        init_data_cmd;

  always_comb begin
    rd_push     = '0;
    rd_push_tag = '0;
    wr_issue    = '0;
    wr_slot     = '0;
    wr_tag      = '0;
    rd_hits     = '0;
    wr_hits     = '0;
    for (int unsigned j = 0; j < NUM_COL_CAND; j++) begin
      rd_hits[col_cand[j].pc][j] = col_issue[j] && is_read(col_cand[j].cmd);
      wr_hits[col_cand[j].pc][j] = col_issue[j] && is_write(col_cand[j].cmd);
      if (col_issue[j] && is_read(col_cand[j].cmd)) begin
        rd_push[col_cand[j].pc] = 1'b1;
        rd_push_tag[col_cand[j].pc] = '{
            col_tag: col_cand[j].tag,
            bank: col_cand[j].bank,
            row: col_cand[j].row,
            col: col_cand[j].col
        };
      end
      if (col_issue[j] && is_write(col_cand[j].cmd)) begin
        wr_issue[col_cand[j].pc] = 1'b1;
        wr_slot[col_cand[j].pc]  = col_in_slot1[j];
        wr_tag[col_cand[j].pc]   = col_cand[j].tag;
      end
    end
  end

  thb_slot_data_t [         NUM_PC-1:0][    NUM_SLOTS-1:0]                    wdata_next;
  logic           [         NUM_PC-1:0][STAGES_PER_PC-1:0]                    release_pending;
  logic           [         NUM_PC-1:0][STAGES_PER_PC-1:0][WDB_IDX_WIDTH-1:0] release_slot;
  logic           [         NUM_PC-1:0][STAGES_PER_PC-1:0]                    release_take;
  logic           [         NUM_PC-1:0]                                       stage_busy;
  logic           [         NUM_PC-1:0]                                       capture_busy;

  // WDB read port, shared by the staging registers of both PCs
  logic           [         NUM_PC-1:0][STAGES_PER_PC-1:0]                    fetch_request;
  logic           [         NUM_PC-1:0][STAGES_PER_PC-1:0][WDB_IDX_WIDTH-1:0] fetch_slot;
  logic           [         NUM_PC-1:0][STAGES_PER_PC-1:0]                    fetch_take;
  logic           [  FETCH_SOURCES-1:0]                                       fetch_flat;
  logic           [  FETCH_SOURCES-1:0]                                       release_flat;
  logic           [FETCH_IDX_WIDTH-1:0]                                       fetch_next;
  logic           [FETCH_IDX_WIDTH-1:0]                                       fetch_pointer;
  logic                                                                       fetch_found;
  logic                                                                       fetch_load;
  logic                                                                       request_valid;
  logic           [FETCH_IDX_WIDTH-1:0]                                       request_source;
  logic           [  WDB_IDX_WIDTH-1:0]                                       request_slot;
  logic                                                                       fill_valid;
  logic           [FETCH_IDX_WIDTH-1:0]                                       fill_source;
  logic           [  WDB_IDX_WIDTH-1:0]                                       take_slot;

  // First requesting source at or after the pointer, with a found bit on top. Two fixed-priority
  // picks, one of the sources at or above the pointer, avoid rotating the requests, whose shifter
  // lay on the critical path from the release pointer to the scheduler's write queue.
  function automatic logic [FETCH_IDX_WIDTH:0] round_robin(
      input logic [FETCH_SOURCES-1:0] flat, input logic [FETCH_IDX_WIDTH-1:0] pointer);
    logic [FETCH_SOURCES-1:0] upper;
    upper = flat & ({FETCH_SOURCES{1'b1}} << pointer);
    round_robin = {1'b0, pointer};
    for (int source = FETCH_SOURCES - 1; source >= 0; source--) begin
      if (flat[source]) round_robin = {1'b1, FETCH_IDX_WIDTH'(source)};
    end
    for (int source = FETCH_SOURCES - 1; source >= 0; source--) begin
      if (upper[source]) round_robin = {1'b1, FETCH_IDX_WIDTH'(source)};
    end
  endfunction

  // sources are numbered {pc, stage}, with gaps when the stage count is not a power of two
  always_comb begin
    fetch_flat   = '0;
    release_flat = '0;
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      for (int unsigned k = 0; k < STAGES_PER_PC; k++) begin
        fetch_flat[(pc<<STAGE_IDX_WIDTH)+k]   = fetch_request[pc][k];
        release_flat[(pc<<STAGE_IDX_WIDTH)+k] = release_pending[pc][k];
      end
    end
  end

  assign fetch_load = !request_valid || wdb_rd_ready;

  // round robin from the pointer
  always_comb begin
    {fetch_found, fetch_next} = round_robin(fetch_flat, fetch_pointer);
    fetch_take = '0;
    if (fetch_load && fetch_found) begin
      fetch_take[fetch_next>>STAGE_IDX_WIDTH][fetch_next[STAGE_IDX_WIDTH-1:0]] = 1'b1;
    end
    take_slot = '0;
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      for (int unsigned k = 0; k < STAGES_PER_PC; k++) begin
        take_slot |= fetch_slot[pc][k] & {WDB_IDX_WIDTH{fetch_take[pc][k]}};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pointer  <= '0;
      request_valid  <= 1'b0;
      request_source <= '0;
      request_slot   <= '0;
      fill_valid     <= 1'b0;
      fill_source    <= '0;
    end else begin
      if (fetch_load) begin
        request_valid <= fetch_found;
        if (fetch_found) begin
          request_source <= fetch_next;
          request_slot   <= take_slot;
          fetch_pointer  <= fetch_next + 1'b1;
        end
      end
      fill_valid  <= request_valid && wdb_rd_ready;
      fill_source <= request_source;
    end
  end

  assign wdb_rd_valid = request_valid;
  assign wdb_rd_slot  = request_slot;

  // write staging and placement per PC
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_pc
    thb_cmd_stage u_stage (
        .clk            (clk),
        .rst_n          (rst_n),
        .ecc_enable     (rcfg.ecc_enable),
        .wl             (rcfg.timing.wl),
        .load_valid     (stg_load[pc].valid),
        .load_stage     (stg_load[pc].stage),
        .load_wdb       (stg_load[pc].wdb),
        .load_atoms     (stg_load[pc].atoms),
        .load_merge     (stg_load[pc].merge),
        .idle           (stg_idle[pc]),
        .ready          (stg_ready[pc]),
        .fetch_request  (fetch_request[pc]),
        .fetch_slot     (fetch_slot[pc]),
        .fetch_take     (fetch_take[pc]),
        .fill_valid     (fill_valid && fill_source >> STAGE_IDX_WIDTH == FETCH_IDX_WIDTH'(pc)),
        .fill_stage     (fill_source[STAGE_IDX_WIDTH-1:0]),
        .fill_line      (wdb_rd_data),
        .merge_valid    (dec_out_valid[pc] && dec_out_tag[pc].col_tag.rmw),
        .merge_stage    (dec_out_tag[pc].col_tag.stage),
        .merge_atom     (dec_out_tag[pc].col_tag.atom),
        .merge_data     (dec_out[pc].data),
        .merge_ue       (dec_out_ue[pc]),
        .enc_data       (enc_data[pc]),
        .enc_poison     (enc_poison[pc]),
        .enc_check      (enc_check[pc]),
        .wr_issue       (wr_issue[pc]),
        .wr_slot        (wr_slot[pc]),
        .wr_stage       (wr_tag[pc].stage),
        .wr_atom        (wr_tag[pc].atom),
        .wr_last        (wr_tag[pc].last),
        .wdata_next     (wdata_next[pc]),
        .release_pending(release_pending[pc]),
        .release_slot   (release_slot[pc]),
        .release_take   (release_take[pc]),
        .busy           (stage_busy[pc])
    );

    thb_cmd_capture #(
        .PC       (pc),
        .TAG_DEPTH(TAG_DEPTH)
    ) u_capture (
        .clk          (clk),
        .rst_n        (rst_n),
        .rdata        (phy_rsp.rdata[pc]),
        .push         (rd_push[pc]),
        .push_tag     (rd_push_tag[pc]),
        .room         (rd_room[pc]),
        .dec_in_valid (dec_in_valid[pc]),
        .dec_in       (dec_in[pc]),
        .dec_in_tag   (dec_in_tag[pc]),
        .dec_out_valid(dec_out_valid[pc]),
        .dec_out_data (dec_out[pc].data),
        .dec_out_tag  (dec_out_tag[pc]),
        .dec_out_ue   (dec_out_ue[pc]),
        .rd_line      (rd_line[pc]),
        .rmw_err      (rmw_err[pc]),
        .phy_err      (phy_err[pc]),
        .busy         (capture_busy[pc])
    );
  end

  // WDB release, one a cycle, round robin from the pointer
  logic [FETCH_IDX_WIDTH-1:0] release_next;
  logic [FETCH_IDX_WIDTH-1:0] release_pointer;
  logic                       release_found;
  logic [  WDB_IDX_WIDTH-1:0] released_slot;

  always_comb begin
    {release_found, release_next} = round_robin(release_flat, release_pointer);
    release_take = '0;
    if (release_found) begin
      release_take[release_next>>STAGE_IDX_WIDTH][release_next[STAGE_IDX_WIDTH-1:0]] = 1'b1;
    end
    released_slot = '0;
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      for (int unsigned k = 0; k < STAGES_PER_PC; k++) begin
        released_slot |= release_slot[pc][k] & {WDB_IDX_WIDTH{release_take[pc][k]}};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_pointer   <= '0;
      wdb_release_valid <= 1'b0;
      wdb_release_slot  <= '0;
    end else begin
      wdb_release_valid <= release_found;
      if (release_found) begin
        release_pointer  <= release_next + 1'b1;
        wdb_release_slot <= released_slot;
      end
    end
  end

  // power-down state for CKE
  logic powered_down;
  logic powered_down_next;

  always_comb begin
    powered_down_next = powered_down;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (issue_row[s].cmd == ROW_PDE || issue_row[s].cmd == ROW_SRE) begin
        powered_down_next = 1'b1;
      end
      if (issue_row[s].cmd == ROW_PDX || issue_row[s].cmd == ROW_SRX) begin
        powered_down_next = 1'b0;
      end
    end
  end

  // PHY request register. CKE follows a PDE or SRE one cycle late and stays
  // low in the cycle that carries the exit command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      powered_down <= 1'b0;
      phy_req      <= '0;
    end else begin
      powered_down       <= powered_down_next;
      phy_req.dram_rst_n <= dram_rst_n;
      phy_req.cke        <= init_cke && !powered_down;
      phy_req.row        <= issue_row;
      phy_req.col        <= issue_col;
      phy_req.wdata      <= wdata_next;
    end
  end

  assign init_data_cmd = is_read(col_cand[CC_INIT].cmd) || is_write(col_cand[CC_INIT].cmd);

  assign idle = !(|stage_busy) && !(|capture_busy) && !(|dec_out_valid) && !request_valid &&
      !fill_valid && !wdb_release_valid;

  // assertions
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_assert
    a_one_read_per_pc :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_hits[pc]));
    a_one_write_per_pc :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_hits[pc]));
    a_scheduler_own_pc :
    assert property (@(posedge clk) disable iff (!rst_n) col_cand[pc].valid |-> col_cand[pc].pc == pc);
  end

  a_one_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fetch_take));
  a_one_release :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(release_take));
  a_fill_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n) wdb_rd_data_valid == fill_valid);
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid && !wdb_rd_ready |=> request_valid && request_slot == $past(
      request_slot
  ));
  a_bank_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(issue_row[0].bank) < CFG.NUM_BANKS && 32'(issue_row[1].bank) < CFG.NUM_BANKS &&
      32'(issue_col[0].bank) < CFG.NUM_BANKS && 32'(issue_col[1].bank) < CFG.NUM_BANKS);
  a_init_no_data :
  assert property (@(posedge clk) disable iff (!rst_n) col_issue[CC_INIT] |-> !init_data_cmd);

`ifndef SYNTHESIS
  // write data slots, modelled apart from the send queues
  localparam int unsigned SLOT_HORIZON = 1024;
  localparam int unsigned HORIZON_WIDTH = $clog2(SLOT_HORIZON);

  logic [HORIZON_WIDTH-1:0]                   model_slot;
  logic [       NUM_PC-1:0][SLOT_HORIZON-1:0] model_expect;
  logic [       NUM_PC-1:0][   NUM_SLOTS-1:0] model_due;

  always_comb begin
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        model_due[pc][s] = model_expect[pc][model_slot+HORIZON_WIDTH'(s)];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_slot   <= '0;
      model_expect <= '0;
    end else begin
      model_slot <= model_slot + HORIZON_WIDTH'(NUM_SLOTS);
      for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
        for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
          model_expect[pc][model_slot+HORIZON_WIDTH'(s)] <= 1'b0;
          if (issue_col[s].pc == 1'(pc) && is_write(issue_col[s].cmd)) begin
            model_expect[pc][model_slot + HORIZON_WIDTH'(NUM_SLOTS + s) + HORIZON_WIDTH'(rcfg.timing.wl)]
                <= 1'b1;
            model_expect[pc][model_slot + HORIZON_WIDTH'(NUM_SLOTS + s + 1) + HORIZON_WIDTH'(rcfg.timing.wl)]
                <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_wdata_assert
    for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
      a_wdata_on_expected_slot :
      assert property (@(posedge clk) disable iff (!rst_n)
          phy_req.wdata[pc][s].valid == model_due[pc][s]);
    end
  end
`endif

endmodule
