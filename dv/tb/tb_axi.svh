// AXI master: queued bursts, random valid gaps and ready backpressure

tb_burst ar_current;
tb_burst aw_current;
axi_ax_t ar_payload;
axi_ax_t aw_payload;
axi_w_t w_payload;
logic ar_valid = 1'b0;
logic aw_valid = 1'b0;
logic w_valid = 1'b0;
logic r_ready = 1'b0;
logic b_ready = 1'b0;

always_comb begin
  axi_req = '0;
  axi_req.ar = ar_payload;
  axi_req.ar_valid = ar_valid;
  axi_req.aw = aw_payload;
  axi_req.aw_valid = aw_valid;
  axi_req.w = w_payload;
  axi_req.w_valid = w_valid;
  axi_req.r_ready = r_ready;
  axi_req.b_ready = b_ready;
end

function automatic axi_ax_t to_ax(tb_burst burst);
  axi_ax_t ax;
  ax = '0;
  ax.id = burst.id[AXI_ID_WIDTH-1:0];
  ax.addr = burst.addr;
  ax.len = 8'(burst.len);
  ax.size = 3'(burst.size);
  ax.burst = burst.kind;
  ax.lock = burst.lock;
  return ax;
endfunction

function automatic bit present_now();
  return $urandom_range(0, 99) >= env.valid_gap_percent;
endfunction

// read address
always @(posedge clk) begin
  if (!rst_n) begin
    env.ar_busy = 1'b0;
    ar_valid <= 1'b0;
    env.ar_log.delete();
  end else begin
    if (env.ar_busy && axi_rsp.ar_ready === 1'b1) begin
      env.ar_log.push_back(ar_current);
      model.read_accepted(ar_current, cycle);
      order.accepted(ar_current, cycle);
      if (rules.measure_acts) begin
        tb_location_t location;
        location = decode_line(longint'(ar_current.addr) >> LINE_OFFSET_WIDTH);
        rules.add_need(location.pc, location.bank, location.row, 2 * (longint'(cycle) + 4));
      end
      env.last_ar_cycle = cycle;
      env.ar_count++;
      env.ar_busy = 1'b0;
    end
    if (!env.ar_busy && env.ar_queue.size() != 0 && present_now()) begin
      ar_current  = env.ar_queue.pop_front();
      env.ar_busy = 1'b1;
      ar_payload <= to_ax(ar_current);
    end
    ar_valid <= env.ar_busy;
  end
end

// write address
always @(posedge clk) begin
  if (!rst_n) begin
    env.aw_busy = 1'b0;
    aw_valid <= 1'b0;
  end else begin
    if (env.aw_busy && axi_rsp.aw_ready === 1'b1) begin
      model.write_accepted(aw_current, cycle);
      order.accepted(aw_current, cycle);
      env.aw_count++;
      env.aw_busy = 1'b0;
    end
    if (!env.aw_busy && env.aw_queue.size() != 0 && present_now()) begin
      aw_current  = env.aw_queue.pop_front();
      env.aw_busy = 1'b1;
      aw_payload <= to_ax(aw_current);
    end
    aw_valid <= env.aw_busy;
  end
end

// write data, in AW order
always @(posedge clk) begin
  if (!rst_n) begin
    env.w_busy = 1'b0;
    w_valid <= 1'b0;
  end else begin
    if (env.w_busy && axi_rsp.w_ready === 1'b1) begin
      env.w_busy = 1'b0;
      env.w_queue[0].w_cycles.push_back(cycle);
      env.w_beat++;
      if (env.w_beat > int'(env.w_queue[0].len)) begin
        void'(env.w_queue.pop_front());
        env.w_beat = 0;
      end
    end
    if (!env.w_busy && env.w_queue.size() != 0 && present_now()) begin
      axi_w_t beat;
      beat.data = env.w_queue[0].data[env.w_beat];
      beat.strb = env.w_queue[0].strb[env.w_beat];
      beat.last = (env.w_beat == int'(env.w_queue[0].len));
      w_payload <= beat;
      env.w_busy = 1'b1;
    end
    w_valid <= env.w_busy;
  end
end

// read data and write responses
axi_r_t r_held;
axi_b_t b_held;
bit r_stalled = 1'b0;
bit b_stalled = 1'b0;

always @(posedge clk) begin
  if (!rst_n) begin
    r_ready <= 1'b0;
    b_ready <= 1'b0;
    r_stalled = 1'b0;
    b_stalled = 1'b0;
    env.r_handshakes.delete();
  end else begin
    if (r_stalled) begin
      expect_true(axi_rsp.r_valid === 1'b1 && axi_rsp.r == r_held,
                  "R valid dropped or payload changed before the handshake");
    end
    if (axi_rsp.r_valid === 1'b1 && r_ready) begin
      tb_burst finished;
      finished = null;
      if (model.reads_by_id.exists(
              int'(axi_rsp.r.id)
          ) && model.reads_by_id[int'(axi_rsp.r.id)].size() != 0)
        finished = model.reads_by_id[int'(axi_rsp.r.id)][0];
      model.check_r(int'(axi_rsp.r.id), axi_rsp.r.data, axi_rsp.r.resp, axi_rsp.r.last, cycle);
      if (finished != null && finished.beats_seen > finished.len) order.read_done(finished, cycle);
      env.r_beats++;
      env.r_handshakes.push_back(longint'(cycle));
      r_stalled = 1'b0;
    end else begin
      r_stalled = (axi_rsp.r_valid === 1'b1);
      r_held = axi_rsp.r;
    end

    if (b_stalled) begin
      expect_true(axi_rsp.b_valid === 1'b1 && axi_rsp.b == b_held,
                  "B valid dropped or payload changed before the handshake");
    end
    if (axi_rsp.b_valid === 1'b1 && b_ready) begin
      model.check_b(int'(axi_rsp.b.id), axi_rsp.b.resp, cycle);
      env.b_count++;
      b_stalled = 1'b0;
    end else begin
      b_stalled = (axi_rsp.b_valid === 1'b1);
      b_held = axi_rsp.b;
    end

    r_ready <= ($urandom_range(0, 99) < env.ready_percent);
    b_ready <= ($urandom_range(0, 99) < env.ready_percent);
  end
end

// data-bus slots counted at the PHY
always @(posedge clk) begin
  for (int pc = 0; pc < NUM_PC; pc++)
  for (int s = 0; s < NUM_SLOTS; s++) if (phy_rsp.rdata[pc][s].valid === 1'b1) env.data_slots++;
end
