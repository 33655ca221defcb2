module thb_axi_fe_formal
  import thb_pkg::*;
#(
    localparam int unsigned ID_WIDTH = 2,
    localparam int unsigned MAX_READS = `FE_READS,
    localparam int unsigned MAX_WRITES = `FE_WRITES,
    localparam int unsigned READ_WIDTH = $clog2(MAX_READS + 1),
    localparam int unsigned WRITE_WIDTH = $clog2(MAX_WRITES + 1),
    localparam int unsigned AGE_WIDTH = 8,
    localparam int unsigned RETURN_DELAY = 3,
    localparam int unsigned PORT_DELAY = 6,
    localparam int unsigned YOUNGER_DELAY = 7
) (
    input  logic                                                clk,
    input  thb_axi_req_t                                        axi_req,
    input  logic                                                init_done,
    input  logic                                                shutdown,
    input  logic         [       NUM_PC-1:0]                    rd_req_ready,
    input  logic         [       NUM_PC-1:0]                    wr_req_ready,
    input  logic         [       NUM_PC-1:0]                    fwd_valid,
    input  logic         [       NUM_PC-1:0][WDB_IDX_WIDTH-1:0] fwd_wdb,
    input  logic                                                wdb_rd_valid,
    input  logic         [WDB_IDX_WIDTH-1:0]                    wdb_rd_slot,
    input  logic                                                wdb_release_valid,
    input  logic         [WDB_IDX_WIDTH-1:0]                    wdb_release_slot,
    input  logic         [       NUM_PC-1:0]                    line_valid,
    input  logic         [       NUM_PC-1:0][ROB_IDX_WIDTH-1:0] line_rob,
    input  logic         [       NUM_PC-1:0]                    line_error,
    input  logic                                                fair,
    output logic         [             15:0]                    assumes,
    output logic         [              8:0]                    asserts,
    output logic         [              7:0]                    covers,
    output logic         [             15:0]                    invariants
);

`ifdef FE_SINGLE_BEAT_READS
  localparam bit SingleBeatReads = 1'b1;
`else
  localparam bit SingleBeatReads = 1'b0;
`endif

  localparam thb_cfg_t CFG = '{
      NUM_BANKS: 4,
      QUEUE_DEPTH: 8,
      ROW_WIDTH: 12,
      AXI_ID_WIDTH: ID_WIDTH
  };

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
  thb_axi_rsp_t                        axi_rsp;
  thb_rd_req_t                         rd_req;
  logic          [         NUM_PC-1:0] rd_req_valid;
  thb_wr_req_t                         wr_req;
  logic          [         NUM_PC-1:0] wr_req_valid;
  thb_fwd_t      [         NUM_PC-1:0] fwd;
  logic          [         NUM_PC-1:0] fwd_ready;
  logic          [WDB_COUNT_WIDTH-1:0] wdb_count;
  logic                                wdb_rd_ready;
  logic                                wdb_rd_data_valid;
  thb_wdb_line_t                       wdb_rd_data;
  thb_rd_line_t  [         NUM_PC-1:0] rd_line;
  logic                                idle;

  always_comb begin
    for (int p = 0; p < NUM_PC; p++) begin
      fwd[p].valid = fwd_valid[p];
      fwd[p].rob = rd_req.rob;
      fwd[p].wdb = fwd_wdb[p];
      rd_line[p].valid = line_valid[p];
      rd_line[p].rob = line_rob[p];
      rd_line[p].data = '0;
      rd_line[p].error = line_error[p];
    end
  end

  thb_axi_fe #(
      .CFG(CFG)
  ) u_fe (
      .clk              (clk),
      .rst_n            (rst_n),
      .axi_req          (axi_req),
      .axi_rsp          (axi_rsp),
      .rcfg             (rcfg),
      .init_done        (init_done),
      .shutdown         (shutdown),
      .rd_req           (rd_req),
      .rd_req_valid     (rd_req_valid),
      .rd_req_ready     (rd_req_ready),
      .wr_req           (wr_req),
      .wr_req_valid     (wr_req_valid),
      .wr_req_ready     (wr_req_ready),
      .fwd              (fwd),
      .fwd_ready        (fwd_ready),
      .wdb_count        (wdb_count),
      .wdb_rd_valid     (wdb_rd_valid),
      .wdb_rd_slot      (wdb_rd_slot),
      .wdb_rd_ready     (wdb_rd_ready),
      .wdb_rd_data_valid(wdb_rd_data_valid),
      .wdb_rd_data      (wdb_rd_data),
      .wdb_release_valid(wdb_release_valid),
      .wdb_release_slot (wdb_release_slot),
      .rd_line          (rd_line),
      .idle             (idle)
  );

  // handshakes
  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic r_fire;
  logic b_fire;

  assign ar_fire = axi_req.ar_valid && axi_rsp.ar_ready;
  assign aw_fire = axi_req.aw_valid && axi_rsp.aw_ready;
  assign w_fire  = axi_req.w_valid && axi_rsp.w_ready;
  assign r_fire  = axi_rsp.r_valid && axi_req.r_ready;
  assign b_fire  = axi_rsp.b_valid && axi_req.b_ready;

  // read bursts in AR order
  logic [ READ_WIDTH-1:0]                      ar_count;
  logic [  MAX_READS-1:0][       ID_WIDTH-1:0] ar_id;
  logic [  MAX_READS-1:0]                      ar_len;
  logic [  MAX_READS-1:0][                1:0] ar_beats;
  logic [  MAX_READS-1:0][      AGE_WIDTH-1:0] ar_age;
  logic [  MAX_READS-1:0][      AGE_WIDTH-1:0] ar_limit;

  // write bursts in AW order
  logic [WRITE_WIDTH-1:0]                      aw_count;
  logic [ MAX_WRITES-1:0][       ID_WIDTH-1:0] aw_id;
  logic [ MAX_WRITES-1:0]                      aw_len;
  logic [ MAX_WRITES-1:0][LINE_ADDR_WIDTH-1:0] aw_line;
  logic [ MAX_WRITES-1:0]                      aw_b;
  logic [ MAX_WRITES-1:0][      AGE_WIDTH-1:0] aw_age;
  logic [ MAX_WRITES-1:0][      AGE_WIDTH-1:0] aw_limit;
  logic [WRITE_WIDTH-1:0]                      w_burst;
  logic                                        w_beat;

  // back end: ROB slots waiting for a line and WDB slots not yet released
  logic [  ROB_DEPTH-1:0]                      rob_wait;
  logic [  ROB_DEPTH-1:0]                      rob_pc;
  logic [  ROB_DEPTH-1:0][                1:0] rob_age;
  logic [  WDB_DEPTH-1:0]                      wdb_live;
  logic [  WDB_DEPTH-1:0][                1:0] wdb_age;

  // burst that an R beat belongs to, the oldest open one of its ID
  logic                                        r_found;
  logic [ READ_WIDTH-1:0]                      r_burst;
  logic                                        b_found;
  logic [WRITE_WIDTH-1:0]                      b_burst;

  always_comb begin
    r_found = 1'b0;
    r_burst = '0;
    for (int k = MAX_READS - 1; k >= 0; k--) begin
      if (READ_WIDTH'(k) < ar_count && ar_beats[k] <= {1'b0, ar_len[k]}
          && ar_id[k] == axi_rsp.r.id[ID_WIDTH-1:0]) begin
        r_found = 1'b1;
        r_burst = READ_WIDTH'(k);
      end
    end
    b_found = 1'b0;
    b_burst = '0;
    for (int k = MAX_WRITES - 1; k >= 0; k--) begin
      if (WRITE_WIDTH'(k) < aw_count && !aw_b[k]) begin
        b_found = 1'b1;
        b_burst = WRITE_WIDTH'(k);
      end
    end
  end

  // response limits, 13 + D + 4n for a read and 6 + 4n for a write, n being the beats of the burst
  // and of older bursts of its direction still open when its count starts
  logic [AGE_WIDTH-1:0] ar_limit_new;
  logic [AGE_WIDTH-1:0] aw_limit_new;

  always_comb begin
    logic [AGE_WIDTH-1:0] beats;
    beats = AGE_WIDTH'(axi_req.ar.len[0]) + 1'b1;
    for (int k = 0; k < MAX_READS; k++) begin
      if (READ_WIDTH'(k) < ar_count && ar_beats[k] <= {1'b0, ar_len[k]}) begin
        beats = beats + AGE_WIDTH'(ar_len[k]) + 1'b1 - AGE_WIDTH'(ar_beats[k]);
      end
    end
    ar_limit_new = AGE_WIDTH'(PORT_DELAY + RETURN_DELAY + YOUNGER_DELAY) + (beats << 2);
    beats = '0;
    for (int k = 0; k < MAX_WRITES; k++) begin
      if (WRITE_WIDTH'(k) <= w_burst && !aw_b[k]) begin
        beats = beats + AGE_WIDTH'(aw_len[k]) + 1'b1;
      end
    end
    aw_limit_new = AGE_WIDTH'(PORT_DELAY) + (beats << 2);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_limit <= '0;
      aw_limit <= '0;
    end else begin
      if (ar_fire) ar_limit[ar_count] <= ar_limit_new;
      if (w_fire && axi_req.w.last) aw_limit[w_burst] <= aw_limit_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_count <= '0;
      ar_id    <= '0;
      ar_len   <= '0;
      ar_beats <= '0;
      ar_age   <= '0;
      aw_count <= '0;
      aw_id    <= '0;
      aw_len   <= '0;
      aw_line  <= '0;
      aw_b     <= '0;
      aw_age   <= '0;
      w_burst  <= '0;
      w_beat   <= 1'b0;
      rob_wait <= '0;
      rob_pc   <= '0;
      rob_age  <= '0;
      wdb_live <= '0;
      wdb_age  <= '0;
    end else begin
      for (int k = 0; k < MAX_READS; k++) begin
        if (READ_WIDTH'(k) < ar_count && ar_age[k] != '1) ar_age[k] <= ar_age[k] + 1'b1;
      end
      for (int k = 0; k < MAX_WRITES; k++) begin
        if (WRITE_WIDTH'(k) < w_burst && aw_age[k] != '1) aw_age[k] <= aw_age[k] + 1'b1;
      end

      if (ar_fire) begin
        ar_id[ar_count]  <= axi_req.ar.id[ID_WIDTH-1:0];
        ar_len[ar_count] <= axi_req.ar.len[0];
        ar_count         <= ar_count + 1'b1;
      end
      if (r_fire && r_found) ar_beats[r_burst] <= ar_beats[r_burst] + 1'b1;

      if (aw_fire) begin
        aw_id[aw_count]   <= axi_req.aw.id[ID_WIDTH-1:0];
        aw_line[aw_count] <= axi_req.aw.addr[AXI_ADDR_WIDTH-1:LINE_OFFSET_WIDTH];
        aw_len[aw_count]  <= axi_req.aw.len[0];
        aw_count          <= aw_count + 1'b1;
      end
      if (w_fire) begin
        if (axi_req.w.last) begin
          w_burst <= w_burst + 1'b1;
          w_beat  <= 1'b0;
        end else begin
          w_beat <= 1'b1;
        end
      end
      if (b_fire && b_found) aw_b[b_burst] <= 1'b1;

      for (int s = 0; s < ROB_DEPTH; s++) begin
        if (rob_wait[s] && rob_age[s] != '1) rob_age[s] <= rob_age[s] + 1'b1;
      end
      for (int s = 0; s < WDB_DEPTH; s++) begin
        if (wdb_live[s] && wdb_age[s] != '1) wdb_age[s] <= wdb_age[s] + 1'b1;
      end
      for (int p = 0; p < NUM_PC; p++) begin
        if (line_valid[p]) rob_wait[line_rob[p]] <= 1'b0;
        if (rd_req_valid[p] && rd_req_ready[p] && !fwd_valid[p]) begin
          rob_wait[rd_req.rob] <= 1'b1;
          rob_pc[rd_req.rob]   <= 1'(p);
          rob_age[rd_req.rob]  <= '0;
        end
        if (wr_req_valid[p] && wr_req_ready[p]) begin
          wdb_live[wr_req.wdb] <= 1'b1;
          wdb_age[wr_req.wdb]  <= '0;
        end
      end
      if (wdb_release_valid) wdb_live[wdb_release_slot] <= 1'b0;
    end
  end

  // AXI master and back end as the port rules and unit contracts allow
  logic                     held_ar;
  logic                     held_aw;
  logic                     held_w;
  thb_axi_ax_t              held_ar_payload;
  thb_axi_ax_t              held_aw_payload;
  thb_axi_w_t               held_w_payload;
  logic                     held_init_done;
  logic                     held_shutdown;
  logic        [NUM_PC-1:0] rd_req_waited;
  logic        [NUM_PC-1:0] wr_req_waited;
  logic                     r_ready_low;
  logic                     b_ready_low;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_ar         <= 1'b0;
      held_aw         <= 1'b0;
      held_w          <= 1'b0;
      held_ar_payload <= '0;
      held_aw_payload <= '0;
      held_w_payload  <= '0;
      held_init_done  <= 1'b0;
      held_shutdown   <= 1'b0;
      rd_req_waited   <= '0;
      wr_req_waited   <= '0;
      r_ready_low     <= 1'b0;
      b_ready_low     <= 1'b0;
    end else begin
      held_ar         <= axi_req.ar_valid && !axi_rsp.ar_ready;
      held_aw         <= axi_req.aw_valid && !axi_rsp.aw_ready;
      held_w          <= axi_req.w_valid && !axi_rsp.w_ready;
      held_ar_payload <= axi_req.ar;
      held_aw_payload <= axi_req.aw;
      held_w_payload  <= axi_req.w;
      held_init_done  <= init_done;
      held_shutdown   <= shutdown;
      rd_req_waited   <= rd_req_valid & ~rd_req_ready;
      wr_req_waited   <= wr_req_valid & ~wr_req_ready;
      r_ready_low     <= axi_rsp.r_valid && !axi_req.r_ready;
      b_ready_low     <= axi_rsp.b_valid && !axi_req.b_ready;
    end
  end

  function automatic logic legal_burst(input thb_axi_ax_t ax);
    logic [11:0] mask;
    logic [12:0] span;
    mask = (12'h1 << ax.size) - 12'h1;
    span = 13'((ax.len[0] + 2'd1) << ax.size);
    legal_burst = ax.size <= 3'd6 && ax.len[7:1] == '0 && ax.burst != 2'b11
        && ax.id[AXI_DEFAULT_ID_WIDTH-1:ID_WIDTH] == '0
        && (ax.burst != AXI_BURST_WRAP || (ax.len[0] && (ax.addr[11:0] & mask) == '0))
        && (ax.burst == AXI_BURST_WRAP || {1'b0, ax.addr[11:0] & ~mask} + span <= 13'h1000);
  endfunction

  logic [NUM_PC-1:0] line_due;
  logic release_due;

  always_comb begin
    line_due = '0;
    for (int s = 0; s < ROB_DEPTH; s++) begin
      if (rob_wait[s] && rob_age[s] >= 2'(RETURN_DELAY)) line_due[rob_pc[s]] = 1'b1;
    end
    release_due = 1'b0;
    for (int s = 0; s < WDB_DEPTH; s++) begin
      if (wdb_live[s] && wdb_age[s] >= 2'(RETURN_DELAY)) release_due = 1'b1;
    end
  end

  // The unit carries concurrent assertions that the formal front end cannot read, so it is read
  // with assertions ignored and the checks below leave as flags that a plain wrapper asserts.
  always_comb begin
    assumes = '1;
    if (rst_n) begin
      if (held_ar) assumes[0] = axi_req.ar_valid && axi_req.ar == held_ar_payload;
      if (held_aw) assumes[1] = axi_req.aw_valid && axi_req.aw == held_aw_payload;
      if (held_w) assumes[2] = axi_req.w_valid && axi_req.w == held_w_payload;
      if (axi_req.ar_valid)
        assumes[3] = ar_count < READ_WIDTH'(MAX_READS) && legal_burst(
          axi_req.ar
        ) && !(SingleBeatReads && axi_req.ar.len[0]);
      if (axi_req.aw_valid) begin
        assumes[4] = aw_count < WRITE_WIDTH'(MAX_WRITES) && legal_burst(axi_req.aw) &&
            axi_req.aw.size == 3'd6 && axi_req.aw.addr[LINE_OFFSET_WIDTH-1:0] == '0;
      end
      if (axi_req.w_valid) begin
        assumes[5] = w_burst < aw_count && axi_req.w.last == (w_beat == aw_len[w_burst])
            && axi_req.w.data == '0;
      end
      if (held_init_done) assumes[6] = init_done;
      if (held_shutdown) assumes[7] = shutdown;

      for (int p = 0; p < NUM_PC; p++) begin
        if (fwd_valid[p]) begin
          assumes[8+p] = rd_req_valid[p] && rd_req_ready[p] && fwd_ready[p] && wdb_live[fwd_wdb[p]];
        end
        if (line_valid[p]) assumes[10+p] = rob_wait[line_rob[p]] && rob_pc[line_rob[p]] == 1'(p);
      end
      if (wdb_release_valid) assumes[12] = wdb_live[wdb_release_slot];
      if (wdb_rd_valid) assumes[13] = wdb_live[wdb_rd_slot];

      // a back end and master that always move on, for the response bounds
      if (fair) begin
        assumes[14] = !wdb_rd_valid && !(r_ready_low && !axi_req.r_ready)
            && !(b_ready_low && !axi_req.b_ready) && (rd_req_waited & ~rd_req_ready) == '0
            && (wr_req_waited & ~wr_req_ready) == '0;
        assumes[15] = (line_due & ~line_valid) == '0 && !(release_due && !wdb_release_valid);
      end
    end
  end

  // every burst answered once, to its own ID, in its own order
  logic [NUM_PC-1:0] rd_take;
  logic [NUM_PC-1:0] wr_take;

  assign rd_take = rd_req_valid & rd_req_ready;
  assign wr_take = wr_req_valid & wr_req_ready;

  always_comb begin
    asserts = '1;
    if (rst_n) begin
      if (r_fire) begin
        asserts[0] = r_found && axi_rsp.r.id[AXI_DEFAULT_ID_WIDTH-1:ID_WIDTH] == '0;
        asserts[1] = axi_rsp.r.last == (ar_beats[r_burst] == {1'b0, ar_len[r_burst]});
      end
      if (b_fire) begin
        asserts[2] = b_found && axi_rsp.b.id == AXI_DEFAULT_ID_WIDTH'(aw_id[b_burst]);
        asserts[3] = b_burst < w_burst;
      end
      if (rd_take != '0) asserts[4] = !rob_wait[rd_req.rob];
      if (wr_take != '0) asserts[5] = !wdb_live[wr_req.wdb];
      asserts[6] = rd_req_valid != 2'b11 && wr_req_valid != 2'b11;

      if (fair) begin
        for (int k = 0; k < MAX_READS; k++) begin
          if (READ_WIDTH'(k) < ar_count && ar_age[k] >= ar_limit[k]) begin
            asserts[7] = asserts[7] && ar_beats[k] > {1'b0, ar_len[k]};
          end
        end
        for (int k = 0; k < MAX_WRITES; k++) begin
          if (WRITE_WIDTH'(k) < w_burst && aw_age[k] >= aw_limit[k]) begin
            asserts[8] = asserts[8] && aw_b[k];
          end
        end
      end
    end
  end

  // Induction invariants, built for the induction task alone because their logic slows the others.
  // A read beat carries a tag of its burst in AR order and its beat number, from the split to the
  // R handshake, and each place that holds beats is tied to the table.
`ifdef INVARIANTS
  localparam int unsigned TAG_WIDTH = READ_WIDTH + 1;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned PLACES = ROB_DEPTH + 1 + OUT_DEPTH;
  localparam int unsigned AR_FIFO_DEPTH = AR_QUEUE_DEPTH - 1;
  localparam int unsigned AW_FIFO_DEPTH = AW_QUEUE_DEPTH - 1;

  logic [READ_WIDTH-1:0]                split_count;
  logic [ ROB_DEPTH-1:0][TAG_WIDTH-1:0] rob_tag;
  logic [ TAG_WIDTH-1:0]                inflight_tag;
  logic [ OUT_DEPTH-1:0][TAG_WIDTH-1:0] out_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_count  <= '0;
      rob_tag      <= '0;
      inflight_tag <= '0;
      out_tag      <= '0;
    end else begin
      if (u_fe.u_rd.pop) split_count <= split_count + 1'b1;
      if (u_fe.u_rd.rob_alloc) rob_tag[u_fe.u_rd.rob_slot] <= {split_count, u_fe.u_rd.beat[0]};
      if (u_fe.u_rob.send_ram) inflight_tag <= rob_tag[u_fe.u_rob.pick_q];
      if (u_fe.u_rob.out_push) begin
        out_tag[u_fe.u_rob.u_out.wr_ptr] <= u_fe.u_rob.inflight_valid ? inflight_tag
            : rob_tag[u_fe.u_rob.bypass_slot];
      end
    end
  end

  // places of read beats: ROB slots, the RAM read stage and the R queue
  logic [PLACES-1:0]                place_valid;
  logic [PLACES-1:0][TAG_WIDTH-1:0] place_tag;
  logic [PLACES-1:0][ ID_WIDTH-1:0] place_id;
  logic [PLACES-1:0]                place_last;
  logic [PLACES-1:0][          4:0] place_rank;

  always_comb begin
    for (int s = 0; s < ROB_DEPTH; s++) begin
      place_valid[s] = u_fe.u_rob.state[s] != 2'd0;
      place_tag[s]   = rob_tag[s];
      place_id[s]    = u_fe.u_rob.id[s];
      place_last[s]  = u_fe.u_rob.last[s];
      place_rank[s]  = 5'd4;
    end
    place_valid[ROB_DEPTH] = u_fe.u_rob.inflight_valid;
    place_tag[ROB_DEPTH]   = inflight_tag;
    place_id[ROB_DEPTH]    = u_fe.u_rob.inflight_id;
    place_last[ROB_DEPTH]  = u_fe.u_rob.inflight_last;
    place_rank[ROB_DEPTH]  = 5'd3;
    for (int i = 0; i < OUT_DEPTH; i++) begin
      int unsigned e;
      e = (int'(u_fe.u_rob.u_out.rd_ptr) + i) % OUT_DEPTH;
      place_valid[ROB_DEPTH+1+i] = 2'(i) < u_fe.u_rob.out_count;
      place_tag[ROB_DEPTH+1+i]   = out_tag[e];
      place_id[ROB_DEPTH+1+i]    = u_fe.u_rob.u_out.slots[e].id;
      place_last[ROB_DEPTH+1+i]  = u_fe.u_rob.u_out.slots[e].last;
      place_rank[ROB_DEPTH+1+i]  = 5'(i);
    end
  end

  // write bursts answered, in AW order
  logic [WRITE_WIDTH-1:0] b_done;

  always_comb begin
    b_done = '0;
    for (int k = 0; k < MAX_WRITES; k++) begin
      b_done = b_done + WRITE_WIDTH'(aw_b[k]);
    end
  end

  always_comb begin
    logic [READ_WIDTH-1:0] k;
    logic                  b;
    logic                  split;
    logic                  found;
    logic                  ok;
    logic [ ROB_DEPTH-1:0] slot_hold;
    logic [ ROB_DEPTH-1:0] slot_tail;

    invariants = '1;
    if (rst_n) begin
      // table shape
      ok = ar_count <= READ_WIDTH'(MAX_READS) && split_count <= ar_count && w_burst <= aw_count
          && b_done <= w_burst;
      for (int j = 0; j < MAX_READS; j++) begin
        if (READ_WIDTH'(j) >= ar_count) ok = ok && ar_beats[j] == '0;
        ok = ok && ar_beats[j] <= {1'b0, ar_len[j]} + 2'd1;
      end
      for (int j = 0; j < MAX_WRITES; j++) begin
        ok = ok && aw_b[j] == (WRITE_WIDTH'(j) < b_done);
      end
      ok = ok && (u_fe.live || (ar_count == '0 && aw_count == '0)) && (u_fe.live_early || !u_fe.live);
      invariants[0] = ok;

      // AR queue: the head register holds burst split_count at beat beat, the FIFO the ones after it
      ok = u_fe.u_rd.u_queue.head_valid || u_fe.u_rd.u_queue.queue_empty;
      ok = ok && u_fe.u_rd.u_queue.u_queue.count <= 3'(AR_FIFO_DEPTH)
          && u_fe.u_rd.u_queue.u_queue.rd_ptr < 3'(AR_FIFO_DEPTH)
          && u_fe.u_rd.u_queue.u_queue.wr_ptr == 3'((u_fe.u_rd.u_queue.u_queue.rd_ptr
          + u_fe.u_rd.u_queue.u_queue.count) % AR_FIFO_DEPTH);
      ok = ok && 5'(ar_count) - 5'(split_count) == 5'(u_fe.u_rd.u_queue.head_valid)
          + 5'(u_fe.u_rd.u_queue.u_queue.count);
      if (u_fe.u_rd.u_queue.head_valid) begin
        ok = ok && u_fe.u_rd.head.id == ar_id[split_count]
            && u_fe.u_rd.head.len == 8'(ar_len[split_count])
            && u_fe.u_rd.beat <= u_fe.u_rd.head.len;
      end else begin
        ok = ok && u_fe.u_rd.beat == '0;
      end
      invariants[1] = ok;
      ok = 1'b1;
      for (int i = 0; i < AR_FIFO_DEPTH; i++) begin
        int unsigned e;
        e = (int'(u_fe.u_rd.u_queue.u_queue.rd_ptr) + i) % AR_FIFO_DEPTH;
        if (3'(i) < u_fe.u_rd.u_queue.u_queue.count) begin
          ok = ok && u_fe.u_rd.u_queue.u_queue.slots[e].id == ar_id[split_count+1+i]
              && u_fe.u_rd.u_queue.u_queue.slots[e].len == 8'(ar_len[split_count+1+i]);
        end
      end
      invariants[2] = ok;

      // every place holds a beat of an open burst, with its ID and last flag
      ok = 1'b1;
      for (int q = 0; q < PLACES; q++) begin
        k = place_tag[q][TAG_WIDTH-1:1];
        b = place_tag[q][0];
        if (place_valid[q]) begin
          split = k < split_count || (k == split_count && u_fe.u_rd.u_queue.head_valid
              && {7'd0, b} < u_fe.u_rd.beat);
          ok = ok && split && place_id[q] == ar_id[k] && place_last[q] == (b == ar_len[k])
              && b <= ar_len[k] && {1'b0, b} >= ar_beats[k];
        end
      end
      invariants[3] = ok;

      // no two places hold one beat
      ok = 1'b1;
      for (int q = 0; q < PLACES; q++) begin
        for (int r = q + 1; r < PLACES; r++) begin
          if (place_valid[q] && place_valid[r]) ok = ok && place_tag[q] != place_tag[r];
        end
      end
      invariants[4] = ok;

      // every beat of an open burst is returned, held in one place or not yet split
      ok = 1'b1;
      for (int j = 0; j < MAX_READS; j++) begin
        for (int c = 0; c < 2; c++) begin
          if (READ_WIDTH'(j) < ar_count && 1'(c) <= ar_len[j]) begin
            found = 1'b0;
            for (int q = 0; q < PLACES; q++) begin
              found = found || (place_valid[q] && place_tag[q] == {READ_WIDTH'(j), 1'(c)});
            end
            split = READ_WIDTH'(j) < split_count || (READ_WIDTH'(j) == split_count
                && u_fe.u_rd.u_queue.head_valid && 8'(c) < u_fe.u_rd.beat);
            ok = ok && (2'(c) < ar_beats[j] ? !found && split : found == split);
          end
        end
      end
      invariants[5] = ok;

      // beats of one ID leave in tag order: R queue, then the read stage, then the ROB
      ok = 1'b1;
      for (int q = 0; q < PLACES; q++) begin
        for (int r = 0; r < PLACES; r++) begin
          if (place_valid[q] && place_valid[r] && place_rank[q] < place_rank[r]
              && place_id[q] == place_id[r]) begin
            ok = ok && place_tag[q] < place_tag[r];
          end
        end
      end
      invariants[6] = ok;

      // ROB chains: hold, tail and next follow the tags of each ID
      for (int j = 0; j < ROB_DEPTH; j++) begin
        slot_hold[j] = 1'b0;
        slot_tail[j] = 1'b1;
        for (int i = 0; i < ROB_DEPTH; i++) begin
          if (i != j && place_valid[i] && place_id[i] == place_id[j]) begin
            if (rob_tag[i] < rob_tag[j]) slot_hold[j] = 1'b1;
            if (rob_tag[i] > rob_tag[j]) slot_tail[j] = 1'b0;
          end
        end
      end
      ok = 1'b1;
      for (int j = 0; j < ROB_DEPTH; j++) begin
        if (place_valid[j]) begin
          ok = ok && u_fe.u_rob.hold[j] == slot_hold[j] && u_fe.u_rob.tail[j] == slot_tail[j];
          if (!slot_tail[j]) begin
            logic [ROB_IDX_WIDTH-1:0] n;
            n  = u_fe.u_rob.next[j];
            ok = ok && place_valid[n] && place_id[n] == place_id[j] && rob_tag[n] > rob_tag[j];
            for (int i = 0; i < ROB_DEPTH; i++) begin
              if (place_valid[i] && place_id[i] == place_id[j]) begin
                ok = ok && !(rob_tag[i] > rob_tag[j] && rob_tag[i] < rob_tag[n]);
              end
            end
          end
        end
      end
      invariants[7] = ok;

      // ROB age order follows the tags
      ok = 1'b1;
      for (int i = 0; i < ROB_DEPTH; i++) begin
        for (int j = i + 1; j < ROB_DEPTH; j++) begin
          if (place_valid[i] && place_valid[j]) begin
            ok = ok && u_fe.u_rob.order[i*ROB_DEPTH-((i*(i+1))>>1)+j-i-1] == (rob_tag[i] < rob_tag[j]);
          end
        end
      end
      invariants[14] = ok;

      // ROB pick and R queue credit
      ok = !u_fe.u_rob.pick_valid_q || (u_fe.u_rob.state[u_fe.u_rob.pick_q] == 2'd2
          && !u_fe.u_rob.hold[u_fe.u_rob.pick_q]);
      ok = ok && u_fe.u_rob.pick_onehot_q == (u_fe.u_rob.pick_valid_q
          ? ROB_DEPTH'(1) << u_fe.u_rob.pick_q : '0);
      ok = ok && u_fe.u_rob.credit == (3'(u_fe.u_rob.out_count) + 3'(u_fe.u_rob.inflight_valid)
          < 3'(OUT_DEPTH)) && 3'(u_fe.u_rob.out_count) + 3'(u_fe.u_rob.inflight_valid) <= 3'(OUT_DEPTH);
      ok = ok && u_fe.u_rob.u_out.rd_ptr < 2'(OUT_DEPTH) && u_fe.u_rob.u_out.wr_ptr
          == 2'((u_fe.u_rob.u_out.rd_ptr + u_fe.u_rob.out_count) % OUT_DEPTH);
      invariants[8] = ok;

      // slots waiting for a line: the back end, the line request register or a forward copy
      ok = 1'b1;
      for (int s = 0; s < ROB_DEPTH; s++) begin
        if (rob_wait[s]) begin
          ok = ok && u_fe.u_rob.state[s] == 2'd1 && u_fe.u_rob.src[s] != 2'd2
              && !(u_fe.u_rd.req_valid && u_fe.u_rd.rd_req.rob == ROB_IDX_WIDTH'(s));
        end
      end
      if (u_fe.u_rd.req_valid) begin
        ok = ok && u_fe.u_rob.state[rd_req.rob] == 2'd1 && u_fe.u_rob.src[rd_req.rob] != 2'd2;
      end
      invariants[9] = ok;

      ok = 1'b1;
      for (int e = 0; e < FWD_DEPTH; e++) begin
        if (u_fe.u_rob.fwd_state[e] == 2'd1 || u_fe.u_rob.fwd_state[e] == 2'd2) begin
          ok = ok && u_fe.u_rob.state[u_fe.u_rob.fwd_rob[e]] == 2'd1
              && u_fe.u_rob.src[u_fe.u_rob.fwd_rob[e]] == 2'd2
              && u_fe.u_rob.src_entry[u_fe.u_rob.fwd_rob[e]] == 2'(e)
              && u_fe.u_wdb.used[u_fe.u_rob.fwd_wdb[e]];
        end
        ok = ok && (u_fe.u_rob.fwd_state[e] == 2'd2)
            == (u_fe.u_wdb.copy_data_valid && u_fe.u_rob.flight_entry == 2'(e));
      end
      if (u_fe.u_wdb.copy_data_valid) begin
        ok = ok && u_fe.u_rob.flight_rob == u_fe.u_rob.fwd_rob[u_fe.u_rob.flight_entry]
            && u_fe.u_rob.flight_onehot == ROB_DEPTH'(1) << u_fe.u_rob.flight_rob;
      end
      invariants[10] = ok;

      // forward entries: a full one feeds a ready slot or the read stage, and the ready flags
      // never promise more entries than are free
      ok = 1'b1;
      for (int e = 0; e < FWD_DEPTH; e++) begin
        logic [ROB_IDX_WIDTH-1:0] slot;
        slot = u_fe.u_rob.fwd_rob[e];
        if (u_fe.u_rob.fwd_state[e] == 2'd3) begin
          ok = ok && ((u_fe.u_rob.state[slot] == 2'd2 && u_fe.u_rob.src[slot] == 2'd2
              && u_fe.u_rob.src_entry[slot] == 2'(e)) || (u_fe.u_rob.inflight_valid
              && u_fe.u_rob.inflight_src == 2'd2 && u_fe.u_rob.inflight_entry == 2'(e)));
        end
      end
      for (int s = 0; s < ROB_DEPTH; s++) begin
        ok = ok && u_fe.u_rob.state[s] != 2'd3;
        if (u_fe.u_rob.state[s] == 2'd2 && u_fe.u_rob.src[s] == 2'd2) begin
          ok = ok && u_fe.u_rob.fwd_state[u_fe.u_rob.src_entry[s]] == 2'd3
              && u_fe.u_rob.fwd_rob[u_fe.u_rob.src_entry[s]] == ROB_IDX_WIDTH'(s);
        end
        if (u_fe.u_rob.state[s] == 2'd1 && u_fe.u_rob.src[s] == 2'd2) begin
          ok = ok && (u_fe.u_rob.fwd_state[u_fe.u_rob.src_entry[s]] == 2'd1
              || u_fe.u_rob.fwd_state[u_fe.u_rob.src_entry[s]] == 2'd2)
              && u_fe.u_rob.fwd_rob[u_fe.u_rob.src_entry[s]] == ROB_IDX_WIDTH'(s);
        end
      end
      if (u_fe.u_rob.inflight_valid && u_fe.u_rob.inflight_src == 2'd2) begin
        ok = ok && u_fe.u_rob.fwd_state[u_fe.u_rob.inflight_entry] == 2'd3;
        for (int s = 0; s < ROB_DEPTH; s++) begin
          ok = ok && !(u_fe.u_rob.state[s] != 2'd0 && u_fe.u_rob.src[s] == 2'd2
              && u_fe.u_rob.src_entry[s] == u_fe.u_rob.inflight_entry);
        end
      end
      begin
        logic [2:0] free;
        free = '0;
        for (int e = 0; e < FWD_DEPTH; e++) free = free + 3'(u_fe.u_rob.fwd_state[e] == 2'd0);
        ok = ok && 3'($countones(u_fe.u_rob.fwd_ready_q)) <= free;
      end
      invariants[15] = ok;

      // write side: outstanding count, AW queue and W beat
      ok = u_fe.u_wr.bursts == 4'(aw_count - b_done);
      ok = ok && (u_fe.u_wr.u_aw_queue.head_valid || u_fe.u_wr.u_aw_queue.queue_empty);
      ok = ok && u_fe.u_wr.u_aw_queue.u_queue.count <= 3'(AW_FIFO_DEPTH)
          && u_fe.u_wr.u_aw_queue.u_queue.rd_ptr < 3'(AW_FIFO_DEPTH)
          && u_fe.u_wr.u_aw_queue.u_queue.wr_ptr == 3'((u_fe.u_wr.u_aw_queue.u_queue.rd_ptr
          + u_fe.u_wr.u_aw_queue.u_queue.count) % AW_FIFO_DEPTH);
      ok = ok && 4'(aw_count) - 4'(w_burst) == 4'(u_fe.u_wr.u_aw_queue.head_valid)
          + 4'(u_fe.u_wr.u_aw_queue.u_queue.count);
      if (u_fe.u_wr.u_aw_queue.head_valid) begin
        ok = ok && u_fe.u_wr.head.id == aw_id[w_burst]
            && u_fe.u_wr.head.len == 8'(aw_len[w_burst]) && u_fe.u_wr.beat == 8'(w_beat)
            && (!w_beat || aw_len[w_burst]);
      end else begin
        ok = ok && u_fe.u_wr.beat == '0 && !w_beat;
      end
      for (int i = 0; i < AW_FIFO_DEPTH; i++) begin
        int unsigned e;
        e = (int'(u_fe.u_wr.u_aw_queue.u_queue.rd_ptr) + i) % AW_FIFO_DEPTH;
        if (3'(i) < u_fe.u_wr.u_aw_queue.u_queue.count) begin
          ok = ok && u_fe.u_wr.u_aw_queue.u_queue.slots[e].id == aw_id[w_burst+1+i]
              && u_fe.u_wr.u_aw_queue.u_queue.slots[e].len == 8'(aw_len[w_burst+1+i]);
        end
      end
      invariants[11] = ok;

      // B queue holds the bursts whose last beat has left the request register, in AW order
      ok = u_fe.u_wr.u_b_queue.count <= 4'(AW_QUEUE_DEPTH) && u_fe.u_wr.u_b_queue.wr_ptr
          == 3'(u_fe.u_wr.u_b_queue.rd_ptr + 3'(u_fe.u_wr.u_b_queue.count));
      if (u_fe.u_wr.req_valid && u_fe.u_wr.req_last) begin
        ok = ok && w_burst != '0 && u_fe.u_wr.req_response.id == aw_id[w_burst-1]
            && u_fe.u_wr.u_b_queue.count == 4'(w_burst) - 4'(b_done) - 4'd1;
      end else begin
        ok = ok && u_fe.u_wr.u_b_queue.count == 4'(w_burst) - 4'(b_done);
      end
      for (int i = 0; i < AW_QUEUE_DEPTH; i++) begin
        logic [2:0] e;
        e = 3'(u_fe.u_wr.u_b_queue.rd_ptr + 3'(i));
        if (4'(i) < u_fe.u_wr.u_b_queue.count) begin
          ok = ok && u_fe.u_wr.u_b_queue.slots[e].id == aw_id[b_done+i];
        end
      end
      invariants[12] = ok;

      // WDB slots: held by the write request register, the back end, a late release or a copy
      ok = u_fe.u_wdb.count == WDB_COUNT_WIDTH'($countones(u_fe.u_wdb.used));
      for (int s = 0; s < WDB_DEPTH; s++) begin
        if (wdb_live[s]) begin
          ok = ok && u_fe.u_wdb.used[s] && !u_fe.u_wdb.held_for_copy[s]
              && !(u_fe.u_wdb.release_q && u_fe.u_wdb.release_q_slot == WDB_IDX_WIDTH'(s));
        end
        if (u_fe.u_wdb.held_for_copy[s]) ok = ok && u_fe.u_wdb.used[s];
      end
      if (u_fe.u_wr.req_valid && u_fe.u_wr.req_send) begin
        ok = ok && u_fe.u_wdb.used[wr_req.wdb] && !wdb_live[wr_req.wdb]
            && !u_fe.u_wdb.held_for_copy[wr_req.wdb]
            && !(u_fe.u_wdb.release_q && u_fe.u_wdb.release_q_slot == wr_req.wdb);
      end
      if (u_fe.u_wdb.release_q) begin
        ok = ok && u_fe.u_wdb.used[u_fe.u_wdb.release_q_slot]
            && !u_fe.u_wdb.held_for_copy[u_fe.u_wdb.release_q_slot];
      end
      invariants[13] = ok;
    end
  end
`else
  assign invariants = '1;
`endif

  // Line requests in AR order, for the cover of a burst on both pseudo-channels. The count matches
  // lines to bursts only while no read has been answered locally.
  localparam int unsigned CAPACITY_WIDTH = 1 + 2 + 12 + 10;

  logic [ READ_WIDTH:0]               ar_lines;
  logic [MAX_READS-1:0][READ_WIDTH:0] ar_first;
  logic [ READ_WIDTH:0]               lines_taken;
  logic                               last_take_pc;
  logic                               local_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_lines     <= '0;
      ar_first     <= '0;
      lines_taken  <= '0;
      last_take_pc <= 1'b0;
      local_seen   <= 1'b0;
    end else begin
      if (ar_fire) begin
        ar_first[ar_count] <= ar_lines;
        ar_lines <= ar_lines + (READ_WIDTH + 1)'(axi_req.ar.len[0]) + 1'b1;
        if (!init_done || shutdown || axi_req.ar.addr[AXI_ADDR_WIDTH-1:CAPACITY_WIDTH] != '0) begin
          local_seen <= 1'b1;
        end
      end
      if (rd_take != '0) begin
        lines_taken  <= lines_taken + 1'b1;
        last_take_pc <= rd_take[NUM_PC-1];
      end
    end
  end

  logic both_pc_burst;
  logic read_after_write;
  logic rob_full;

  always_comb begin
    both_pc_burst = 1'b0;
    for (int k = 0; k < MAX_READS; k++) begin
      if (READ_WIDTH'(k) < ar_count && ar_len[k] && lines_taken == ar_first[k] + 1'b1
          && rd_take != '0 && rd_take[NUM_PC-1] != last_take_pc) begin
        both_pc_burst = !local_seen;
      end
    end
    read_after_write = 1'b0;
    for (int k = 0; k < MAX_WRITES; k++) begin
      if (WRITE_WIDTH'(k) < aw_count && aw_b[k] && ar_fire
          && aw_id[k] == axi_req.ar.id[ID_WIDTH-1:0]
          && aw_line[k] == axi_req.ar.addr[AXI_ADDR_WIDTH-1:LINE_OFFSET_WIDTH]) begin
        read_after_write = 1'b1;
      end
    end
    rob_full = (rob_wait == '1);
  end

  // reachability of the checked cases
  assign covers[0] = rst_n && r_fire && axi_rsp.r.last && ar_len[r_burst];
  assign covers[1] = rst_n && b_fire && aw_len[b_burst];
  assign covers[2] = rst_n && (rd_take & fwd_valid) != '0;
  assign covers[3] = rst_n && r_fire && axi_rsp.r.last && ar_count == READ_WIDTH'(MAX_READS);
  assign covers[4] = rst_n && both_pc_burst;
  assign covers[5] = rst_n && rob_full;
  assign covers[6] = rst_n && rob_full && axi_req.ar_valid && !axi_rsp.ar_ready
      && ar_count >= READ_WIDTH'(AR_QUEUE_DEPTH);
  assign covers[7] = rst_n && read_after_write;

`ifndef FORMAL
  // verilator lint_off SYNCASYNCNET
  r_to_open_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_fire |-> r_found && axi_rsp.r.id[AXI_DEFAULT_ID_WIDTH-1:ID_WIDTH] == '0);

  r_last_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_fire |-> axi_rsp.r.last == (ar_beats[r_burst] == {1'b0, ar_len[r_burst]}));

  b_in_aw_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_fire |-> b_found && axi_rsp.b.id == AXI_DEFAULT_ID_WIDTH'(aw_id[b_burst]));

  b_after_last_w :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> b_burst < w_burst);

  rob_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) rd_take != '0 |-> !rob_wait[rd_req.rob]);

  wdb_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_take != '0 |-> !wdb_live[wr_req.wdb]);

  one_request_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      rd_req_valid
  ) && $onehot0(
      wr_req_valid
  ));

  r_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fair |-> asserts[7]);

  b_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fair |-> asserts[8]);

  invariants_hold :
  assert property (@(posedge clk) disable iff (!rst_n) invariants == '1);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
