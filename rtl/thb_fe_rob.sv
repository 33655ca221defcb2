module thb_fe_rob
  import thb_pkg::*;
#(
    parameter int unsigned ID_WIDTH = 8
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             live,
    output logic                             alloc_ok,
    output logic         [ROB_IDX_WIDTH-1:0] alloc_slot,
    input  logic                             alloc_valid,
    input  logic         [     ID_WIDTH-1:0] alloc_id,
    input  logic                             alloc_last,
    input  logic                             alloc_local,
    input  logic         [              1:0] alloc_resp,
    input  thb_rd_line_t [       NUM_PC-1:0] rd_line,
    input  thb_fwd_t     [       NUM_PC-1:0] fwd,
    output logic         [       NUM_PC-1:0] fwd_ready,
    output logic                             copy_valid,
    output logic         [WDB_IDX_WIDTH-1:0] copy_slot,
    input  logic                             copy_grant,
    input  logic                             copy_data_valid,
    input  logic         [   LINE_WIDTH-1:0] copy_data,
    output logic         [    WDB_DEPTH-1:0] copy_pending,
    output logic                             r_valid,
    input  logic                             r_ready,
    output logic         [     ID_WIDTH-1:0] r_id,
    output logic         [   LINE_WIDTH-1:0] r_data,
    output logic         [              1:0] r_resp,
    output logic                             r_last,
    output logic                             empty
);

  localparam int unsigned FwdIdxWidth = $clog2(FWD_DEPTH);
  localparam int unsigned FwdCountWidth = $clog2(FWD_DEPTH + 1);
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned CreditWidth = OutCountWidth + 1;
  localparam int unsigned TurnWidth = (NUM_PC > 1) ? $clog2(NUM_PC) : 1;
  localparam int unsigned OrderWidth = ROB_DEPTH * (ROB_DEPTH - 1) / 2;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_WAIT,
    SLOT_READY
  } slot_state_e;

  typedef enum logic [1:0] {
    SRC_PC0,
    SRC_PC1,
    SRC_FWD,
    SRC_ZERO
  } line_src_e;

  typedef enum logic [1:0] {
    FWD_FREE,
    FWD_COPY,
    FWD_FLIGHT,
    FWD_FULL
  } fwd_state_e;

  typedef struct packed {
    logic [ID_WIDTH-1:0]   id;
    logic [LINE_WIDTH-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } beat_t;

  // slots
  slot_state_e [    ROB_DEPTH-1:0]                    state;
  line_src_e   [    ROB_DEPTH-1:0]                    src;
  logic        [    ROB_DEPTH-1:0][  FwdIdxWidth-1:0] src_entry;
  logic        [    ROB_DEPTH-1:0][              1:0] resp;
  logic        [    ROB_DEPTH-1:0][     ID_WIDTH-1:0] id;
  logic        [    ROB_DEPTH-1:0]                    last;

  // Beats of one ID are chained through next in AR order. A beat with hold set waits for an older
  // beat of its ID, and tail marks the youngest.
  logic        [    ROB_DEPTH-1:0]                    hold;
  logic        [    ROB_DEPTH-1:0]                    tail;
  logic        [    ROB_DEPTH-1:0][ROB_IDX_WIDTH-1:0] next;

  // same-ID predecessor
  logic        [    ROB_DEPTH-1:0]                    pred_match;
  logic                                               pred_found;
  logic        [ROB_IDX_WIDTH-1:0]                    pred_slot;

  // allocation order, bit order_index(i, j) set while slot i is older than slot j (i < j)
  logic        [    ROB_DEPTH-1:0]                    alloc_onehot;
  logic        [   OrderWidth-1:0]                    order;

  // pick stage
  logic        [    ROB_DEPTH-1:0]                    eligible;
  logic        [    ROB_DEPTH-1:0]                    copying;
  logic        [    ROB_DEPTH-1:0]                    arriving;
  logic        [    ROB_DEPTH-1:0]                    released;
  logic        [    ROB_DEPTH-1:0]                    sending;
  logic        [    ROB_DEPTH-1:0]                    candidate;
  logic        [    ROB_DEPTH-1:0]                    oldest;
  logic                                               pick_found;
  logic        [ROB_IDX_WIDTH-1:0]                    pick;
  logic                                               pick_valid_q;
  logic        [ROB_IDX_WIDTH-1:0]                    pick_q;
  logic        [    ROB_DEPTH-1:0]                    pick_onehot_q;

  // fields of the registered pick
  line_src_e                                          pick_src;
  logic        [  FwdIdxWidth-1:0]                    pick_entry;
  logic        [     ID_WIDTH-1:0]                    pick_id;
  logic        [              1:0]                    pick_resp;
  logic                                               pick_last;
  logic                                               pick_tail;
  logic        [ROB_IDX_WIDTH-1:0]                    pick_next;

  // send
  logic                                               credit;
  logic                                               send_ram;
  logic                                               bypass_ready;
  logic                                               stored_ready;
  logic                                               bypass_first;
  logic                                               bypass;
  logic                                               bypass_pc;
  logic        [       NUM_PC-1:0]                    line_hold;
  logic        [       NUM_PC-1:0]                    line_tail;
  logic        [       NUM_PC-1:0][ROB_IDX_WIDTH-1:0] line_next;
  logic        [       NUM_PC-1:0]                    line_open;
  logic        [       NUM_PC-1:0][     ID_WIDTH-1:0] line_id;
  logic        [       NUM_PC-1:0][              1:0] line_resp;
  logic        [       NUM_PC-1:0]                    line_last;
  logic        [ROB_IDX_WIDTH-1:0]                    bypass_slot;
  logic                                               bypass_tail;
  logic        [ROB_IDX_WIDTH-1:0]                    bypass_next;
  logic                                               send_valid;
  logic        [ROB_IDX_WIDTH-1:0]                    send_slot;

  // RAM read stage
  logic                                               inflight_valid;
  line_src_e                                          inflight_src;
  logic        [  FwdIdxWidth-1:0]                    inflight_entry;
  logic        [     ID_WIDTH-1:0]                    inflight_id;
  logic        [              1:0]                    inflight_resp;
  logic                                               inflight_last;
  logic        [       NUM_PC-1:0][   LINE_WIDTH-1:0] ram_rdata;
  logic        [   LINE_WIDTH-1:0]                    inflight_data;

  // output queue
  beat_t                                              out_push_data;
  beat_t                                              out_head;
  logic                                               out_push;
  logic                                               out_pop;
  logic                                               out_empty;
  logic                                               out_full;
  logic        [OutCountWidth-1:0]                    out_count;

  // forward buffer
  fwd_state_e  [    FWD_DEPTH-1:0]                    fwd_state;
  logic        [    FWD_DEPTH-1:0][WDB_IDX_WIDTH-1:0] fwd_wdb;
  logic        [    FWD_DEPTH-1:0][ROB_IDX_WIDTH-1:0] fwd_rob;
  logic        [    FWD_DEPTH-1:0][   LINE_WIDTH-1:0] fwd_data;
  logic        [       NUM_PC-1:0][  FwdIdxWidth-1:0] fwd_entry;
  logic        [  FwdIdxWidth-1:0]                    copy_entry;
  logic        [  FwdIdxWidth-1:0]                    flight_entry;
  logic        [ROB_IDX_WIDTH-1:0]                    flight_rob;
  logic        [    ROB_DEPTH-1:0]                    flight_onehot;
  logic                                               fwd_release;
  logic        [FwdCountWidth-1:0]                    fwd_free_next;
  logic        [       NUM_PC-1:0]                    fwd_ready_q;
  logic        [    TurnWidth-1:0]                    fwd_turn;

  // Prefix OR in log depth, because a priority loop over 64 slots is built as a serial chain.
  function automatic logic [ROB_DEPTH-1:0] set_below(logic [ROB_DEPTH-1:0] bits);
    logic [ROB_DEPTH-1:0] below;
    below = bits << 1;
    for (int shift = 1; shift < ROB_DEPTH; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return below;
  endfunction

  function automatic logic [ROB_DEPTH-1:0] lowest_set(logic [ROB_DEPTH-1:0] bits);
    return bits & ~set_below(bits);
  endfunction

  // one bit per pair of slots, row by row of the upper triangle
  function automatic int unsigned order_index(int unsigned low, int unsigned high);
    return low * ROB_DEPTH - ((low * (low + 1)) >> 1) + high - low - 1;
  endfunction

  function automatic logic slot_older(logic [OrderWidth-1:0] bits, int unsigned first,
                                      int unsigned second);
    if (first < second) begin
      return bits[order_index(first, second)];
    end
    return !bits[order_index(second, first)];
  endfunction

  // lowest free slot
  always_comb begin
    logic [ROB_DEPTH-1:0] free;
    for (int i = 0; i < ROB_DEPTH; i++) begin
      free[i] = (state[i] == SLOT_FREE);
    end
    alloc_ok     = (free != '0);
    alloc_onehot = lowest_set(free);
    alloc_slot   = '0;
    for (int i = 0; i < ROB_DEPTH; i++) begin
      alloc_slot = alloc_slot | (ROB_IDX_WIDTH'(i) & {ROB_IDX_WIDTH{alloc_onehot[i]}});
    end
  end

  // youngest beat of the same ID, only one slot of an ID has tail set
  always_comb begin
    for (int i = 0; i < ROB_DEPTH; i++) begin
      pred_match[i] = (state[i] != SLOT_FREE) && tail[i] && (id[i] == alloc_id);
    end
    pred_found = (pred_match != '0);
    pred_slot  = '0;
    for (int i = 0; i < ROB_DEPTH; i++) begin
      pred_slot = pred_slot | (ROB_IDX_WIDTH'(i) & {ROB_IDX_WIDTH{pred_match[i]}});
    end
  end

  // A line is picked in the cycle before it is sent, the oldest in AR order of the lines that will
  // be ready and free of a hold in the next cycle. The pick is made again every cycle in which it is
  // not sent, so that an older line that completes meanwhile goes first. The candidates are vectors
  // of registers and decoded tags, and the age search reads the order bits only. While R is free and
  // no stored line is ready, the arriving lines stay out of the search, so that the hold lookup of
  // the bypass is not in front of it, and a line that does not bypass is found a cycle later. A
  // stored line released by a bypass waits a cycle too, because finding it would take a second
  // lookup behind the tag.
  assign bypass_ready = !pick_valid_q && out_empty && !inflight_valid && !copy_data_valid;

  always_comb begin
    arriving = '0;
    for (int p = 0; p < NUM_PC; p++) begin
      if (rd_line[p].valid) begin
        arriving[rd_line[p].rob] = 1'b1;
      end
    end
    released = (send_ram && !pick_tail) ? ROB_DEPTH'(1) << pick_next : '0;
    sending  = send_ram ? pick_onehot_q : '0;
    for (int i = 0; i < ROB_DEPTH; i++) begin
      eligible[i] = (state[i] == SLOT_READY) && !hold[i];
      copying[i]  = copy_data_valid && flight_onehot[i];
    end
    stored_ready = (eligible != '0);
    bypass_first = bypass_ready && !stored_ready;
    for (int i = 0; i < ROB_DEPTH; i++) begin
      candidate[i] = ((state[i] == SLOT_READY) || copying[i] || (arriving[i] && !bypass_first))
          && (!hold[i] || released[i]) && !sending[i];
    end

    for (int i = 0; i < ROB_DEPTH; i++) begin
      logic beaten;
      beaten = 1'b0;
      for (int j = 0; j < ROB_DEPTH; j++) begin
        if (j != i) begin
          beaten = beaten || (candidate[j] && slot_older(order, j, i));
        end
      end
      oldest[i] = candidate[i] && !beaten;
    end
    pick_found = (candidate != '0);
    pick       = '0;
    for (int i = 0; i < ROB_DEPTH; i++) begin
      pick = pick | (ROB_IDX_WIDTH'(i) & {ROB_IDX_WIDTH{oldest[i]}});
    end
  end

  // The credit is kept in a register, because the send feeds the candidate masks of the search.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit <= 1'b1;
    end else begin
      credit <= (CreditWidth'(out_count) + CreditWidth'(out_push) + CreditWidth'(send_ram))
          < (CreditWidth'(OutDepth) + CreditWidth'(out_pop));
    end
  end

  assign send_ram = live && credit && pick_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q  <= 1'b0;
      pick_q        <= '0;
      pick_onehot_q <= '0;
    end else begin
      pick_valid_q  <= pick_found;
      pick_q        <= pick;
      pick_onehot_q <= oldest;
    end
  end

  // slot fields by AND-OR on the one-hot pick
  always_comb begin
    logic [1:0] src_bits;
    src_bits   = '0;
    pick_entry = '0;
    pick_id    = '0;
    pick_resp  = '0;
    pick_last  = 1'b0;
    pick_tail  = 1'b0;
    pick_next  = '0;
    for (int i = 0; i < ROB_DEPTH; i++) begin
      src_bits   = src_bits | (src[i] & {2{pick_onehot_q[i]}});
      pick_entry = pick_entry | (src_entry[i] & {FwdIdxWidth{pick_onehot_q[i]}});
      pick_id    = pick_id | (id[i] & {ID_WIDTH{pick_onehot_q[i]}});
      pick_resp  = pick_resp | (resp[i] & {2{pick_onehot_q[i]}});
      pick_last  = pick_last | (last[i] & pick_onehot_q[i]);
      pick_tail  = pick_tail | (tail[i] & pick_onehot_q[i]);
      pick_next  = pick_next | (next[i] & {ROB_IDX_WIDTH{pick_onehot_q[i]}});
    end
    pick_src = line_src_e'(src_bits);
  end

  // A line goes straight to R only when nothing is queued or ready ahead of it and it is the only
  // line that can go, so that it is the oldest one. Only the first valid line is tried, so the R
  // data select waits for the valid bits alone and not for the hold lookup.
  always_comb begin
    for (int p = 0; p < NUM_PC; p++) begin
      line_hold[p] = hold[rd_line[p].rob];
      line_tail[p] = tail[rd_line[p].rob];
      line_next[p] = next[rd_line[p].rob];
      line_id[p]   = id[rd_line[p].rob];
      line_resp[p] = resp[rd_line[p].rob];
      line_last[p] = last[rd_line[p].rob];
      line_open[p] = rd_line[p].valid && !line_hold[p];
    end
    bypass_pc = 1'b0;
    for (int p = NUM_PC - 1; p >= 0; p--) begin
      if (rd_line[p].valid) begin
        bypass_pc = p[0];
      end
    end
    bypass = bypass_first && line_open == (NUM_PC'(1) << bypass_pc);
    bypass_slot = rd_line[bypass_pc].rob;
    bypass_tail = line_tail[bypass_pc];
    bypass_next = line_next[bypass_pc];
    send_valid = send_ram || bypass;
    send_slot = send_ram ? pick_q : bypass_slot;
  end

  // slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ROB_DEPTH; i++) begin
        state[i] <= SLOT_FREE;
        src[i]   <= SRC_ZERO;
      end
      src_entry <= '0;
      resp      <= '0;
      last      <= '0;
      hold      <= '0;
      tail      <= '0;
      next      <= '0;
    end else begin
      if (alloc_valid) begin
        state[alloc_slot] <= alloc_local ? SLOT_READY : SLOT_WAIT;
        src[alloc_slot]   <= alloc_local ? SRC_ZERO : SRC_PC0;
        resp[alloc_slot]  <= alloc_resp;
        last[alloc_slot]  <= alloc_last;
        hold[alloc_slot]  <= pred_found && !(send_valid && send_slot == pred_slot);
        tail[alloc_slot]  <= 1'b1;
        for (int i = 0; i < ROB_DEPTH; i++) begin
          if (pred_match[i]) begin
            tail[i] <= 1'b0;
            next[i] <= alloc_slot;
          end
        end
      end

      for (int p = 0; p < NUM_PC; p++) begin
        if (rd_line[p].valid) begin
          state[rd_line[p].rob] <= SLOT_READY;
          src[rd_line[p].rob]   <= (p == 0) ? SRC_PC0 : SRC_PC1;
          if (rd_line[p].error) begin
            resp[rd_line[p].rob] <= AXI_RESP_SLVERR;
          end
        end
        if (fwd[p].valid) begin
          src[fwd[p].rob]       <= SRC_FWD;
          src_entry[fwd[p].rob] <= fwd_entry[p];
        end
      end

      if (copy_data_valid) begin
        state[flight_rob] <= SLOT_READY;
      end

      if (bypass) begin
        state[bypass_slot] <= SLOT_FREE;
        tail[bypass_slot]  <= 1'b0;
        if (!bypass_tail) begin
          hold[bypass_next] <= 1'b0;
        end
      end

      for (int i = 0; i < ROB_DEPTH; i++) begin
        if (send_ram && pick_onehot_q[i]) begin
          state[i] <= SLOT_FREE;
          tail[i]  <= 1'b0;
        end
      end
      if (send_ram && !pick_tail) begin
        hold[pick_next] <= 1'b0;
      end

    end
  end

  // a new slot is younger than every other
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order <= '0;
    end else if (alloc_valid) begin
      for (int low = 0; low < ROB_DEPTH; low++) begin
        for (int high = low + 1; high < ROB_DEPTH; high++) begin
          if (alloc_onehot[high]) begin
            order[order_index(low, high)] <= 1'b1;
          end else if (alloc_onehot[low]) begin
            order[order_index(low, high)] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      id[alloc_slot] <= alloc_id;
    end
  end

  // data stores, one write port per pseudo-channel
  for (genvar p = 0; p < NUM_PC; p++) begin : g_data
    thb_ram_1r1w #(
        .DEPTH(ROB_DEPTH),
        .WIDTH(LINE_WIDTH)
    ) u_ram (
        .clk  (clk),
        .we   (rd_line[p].valid),
        .waddr(rd_line[p].rob),
        .wdata(rd_line[p].data),
        .re   (send_ram),
        .raddr(pick_q),
        .rdata(ram_rdata[p])
    );
  end

  // RAM read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_valid <= 1'b0;
      inflight_src   <= SRC_ZERO;
      inflight_entry <= '0;
      inflight_resp  <= '0;
      inflight_last  <= 1'b0;
    end else begin
      inflight_valid <= send_ram;
      if (send_ram) begin
        inflight_src   <= pick_src;
        inflight_entry <= pick_entry;
        inflight_resp  <= pick_resp;
        inflight_last  <= pick_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send_ram) begin
      inflight_id <= pick_id;
    end
  end

  always_comb begin
    case (inflight_src)
      SRC_PC0: inflight_data = ram_rdata[0];
      SRC_PC1: inflight_data = ram_rdata[NUM_PC-1];
      SRC_FWD: inflight_data = fwd_data[inflight_entry];
      default: inflight_data = '0;
    endcase
  end

  // output queue, its head is the R register
  always_comb begin
    out_push = inflight_valid || bypass;
    if (inflight_valid) begin
      out_push_data.id   = inflight_id;
      out_push_data.data = inflight_data;
      out_push_data.resp = inflight_resp;
      out_push_data.last = inflight_last;
    end else begin
      out_push_data.id   = line_id[bypass_pc];
      out_push_data.data = rd_line[bypass_pc].data;
      out_push_data.resp = rd_line[bypass_pc].error ? AXI_RESP_SLVERR : line_resp[bypass_pc];
      out_push_data.last = line_last[bypass_pc];
    end
  end

  thb_fe_fifo #(
      .DEPTH  (OutDepth),
      .entry_t(beat_t)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (out_push),
      .push_data(out_push_data),
      .pop      (out_pop),
      .head     (out_head),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  assign r_valid = !out_empty;
  assign out_pop = r_valid && r_ready;
  assign r_id = out_head.id;
  assign r_data = out_head.data;
  assign r_resp = out_head.resp;
  assign r_last = out_head.last;

  // forward buffer entries, one reserved for each pseudo-channel that is ready
  always_comb begin
    logic [FWD_DEPTH-1:0] remaining;
    for (int e = 0; e < FWD_DEPTH; e++) begin
      remaining[e] = (fwd_state[e] == FWD_FREE);
    end
    for (int p = 0; p < NUM_PC; p++) begin
      fwd_entry[p] = '0;
      for (int e = FWD_DEPTH - 1; e >= 0; e--) begin
        if (remaining[e]) begin
          fwd_entry[p] = FwdIdxWidth'(e);
        end
      end
      if (fwd[p].valid) begin
        remaining[fwd_entry[p]] = 1'b0;
      end
    end
  end

  // copy requests and slots they still need
  always_comb begin
    copy_valid   = 1'b0;
    copy_entry   = '0;
    copy_pending = '0;
    for (int e = FWD_DEPTH - 1; e >= 0; e--) begin
      if (fwd_state[e] == FWD_COPY) begin
        copy_valid = 1'b1;
        copy_entry = FwdIdxWidth'(e);
      end
    end
    for (int e = 0; e < FWD_DEPTH; e++) begin
      if (fwd_state[e] == FWD_COPY || fwd_state[e] == FWD_FLIGHT) begin
        copy_pending[fwd_wdb[e]] = 1'b1;
      end
    end
    copy_slot = fwd_wdb[copy_entry];
  end

  always_comb begin
    fwd_release   = inflight_valid && (inflight_src == SRC_FWD);
    fwd_free_next = FwdCountWidth'(fwd_release);
    for (int e = 0; e < FWD_DEPTH; e++) begin
      fwd_free_next = fwd_free_next + FwdCountWidth'(fwd_state[e] == FWD_FREE);
    end
    for (int p = 0; p < NUM_PC; p++) begin
      fwd_free_next = fwd_free_next - FwdCountWidth'(fwd[p].valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < FWD_DEPTH; e++) begin
        fwd_state[e] <= FWD_FREE;
      end
      fwd_wdb       <= '0;
      fwd_rob       <= '0;
      flight_entry  <= '0;
      flight_rob    <= '0;
      flight_onehot <= '0;
      fwd_ready_q   <= '0;
      fwd_turn      <= '0;
    end else begin
      for (int p = 0; p < NUM_PC; p++) begin
        if (fwd[p].valid) begin
          fwd_state[fwd_entry[p]] <= FWD_COPY;
          fwd_wdb[fwd_entry[p]]   <= fwd[p].wdb;
          fwd_rob[fwd_entry[p]]   <= fwd[p].rob;
        end
      end
      if (copy_grant) begin
        fwd_state[copy_entry] <= FWD_FLIGHT;
        flight_entry          <= copy_entry;
        flight_rob            <= fwd_rob[copy_entry];
        flight_onehot         <= ROB_DEPTH'(1) << fwd_rob[copy_entry];
      end
      if (copy_data_valid) begin
        fwd_state[flight_entry] <= FWD_FULL;
      end
      if (fwd_release) begin
        fwd_state[inflight_entry] <= FWD_FREE;
      end
      for (int p = 0; p < NUM_PC; p++) begin
        fwd_ready_q[p] <= (fwd_free_next >= FwdCountWidth'(NUM_PC))
            || (fwd_free_next != '0 && fwd_turn == TurnWidth'(p));
      end
      fwd_turn <= (fwd_turn == TurnWidth'(NUM_PC - 1)) ? '0 : fwd_turn + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_data_valid) begin
      fwd_data[flight_entry] <= copy_data;
    end
  end

  assign fwd_ready = fwd_ready_q & {NUM_PC{live}};

  always_comb begin
    empty = !inflight_valid && out_empty;
    for (int i = 0; i < ROB_DEPTH; i++) begin
      empty = empty && (state[i] == SLOT_FREE);
    end
    for (int e = 0; e < FWD_DEPTH; e++) begin
      empty = empty && (fwd_state[e] == FWD_FREE);
    end
  end

  // checks of the age order
  logic [ROB_DEPTH-1:0] live_slots;
  logic [ROB_DEPTH-1:0] bypass_release_q;

  function automatic logic any_older(logic [ROB_DEPTH-1:0] set, logic [ROB_IDX_WIDTH-1:0] slot);
    logic found;
    found = 1'b0;
    for (int j = 0; j < ROB_DEPTH; j++) begin
      found = found || (set[j] && j != int'(slot) && slot_older(order, j, int'(slot)));
    end
    return found;
  endfunction

  function automatic logic any_younger(logic [ROB_DEPTH-1:0] set, logic [ROB_IDX_WIDTH-1:0] slot);
    logic found;
    found = 1'b0;
    for (int j = 0; j < ROB_DEPTH; j++) begin
      found = found || (set[j] && j != int'(slot) && slot_older(order, int'(slot), j));
    end
    return found;
  endfunction

  always_comb begin
    for (int i = 0; i < ROB_DEPTH; i++) begin
      live_slots[i] = (state[i] != SLOT_FREE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_release_q <= '0;
    end else begin
      bypass_release_q <= (bypass && !bypass_tail) ? ROB_DEPTH'(1) << bypass_next : '0;
    end
  end

  // chain and forward checks
  logic [ROB_DEPTH-1:0] older_of_id;
  logic [ROB_DEPTH-1:0] younger_of_id;
  logic [ROB_DEPTH-1:0] chain_ok;
  logic [ROB_DEPTH-1:0] slot_source_ok;
  logic [FWD_DEPTH-1:0] entry_ok;
  logic [FwdCountWidth-1:0] fwd_free;
  logic [ROB_DEPTH-1:0] spare_state;
  logic order_ok;
  logic [ROB_DEPTH-1:0][ROB_IDX_WIDTH:0] older_count;

  always_comb begin
    for (int j = 0; j < ROB_DEPTH; j++) begin
      older_of_id[j]   = 1'b0;
      younger_of_id[j] = 1'b0;
      for (int i = 0; i < ROB_DEPTH; i++) begin
        if (i != j && live_slots[i] && id[i] == id[j]) begin
          older_of_id[j]   = older_of_id[j] || slot_older(order, i, j);
          younger_of_id[j] = younger_of_id[j] || slot_older(order, j, i);
        end
      end
    end
    // the order of the live slots is total exactly when no two of them have as many older ones
    for (int i = 0; i < ROB_DEPTH; i++) begin
      spare_state[i] = !(state[i] inside {SLOT_FREE, SLOT_WAIT, SLOT_READY});
      older_count[i] = '0;
      for (int j = 0; j < ROB_DEPTH; j++) begin
        if (j != i && live_slots[j] && slot_older(order, j, i)) begin
          older_count[i] = older_count[i] + 1'b1;
        end
      end
    end
    order_ok = 1'b1;
    for (int i = 0; i < ROB_DEPTH; i++) begin
      for (int j = i + 1; j < ROB_DEPTH; j++) begin
        if (live_slots[i] && live_slots[j]) begin
          order_ok = order_ok && older_count[i] != older_count[j];
        end
      end
    end
    for (int j = 0; j < ROB_DEPTH; j++) begin
      chain_ok[j] = 1'b1;
      if (live_slots[j] && !tail[j]) begin
        chain_ok[j] = live_slots[next[j]] && id[next[j]] == id[j] && next[j] != ROB_IDX_WIDTH'(j)
            && slot_older(order, j, int'(next[j]));
        for (int i = 0; i < ROB_DEPTH; i++) begin
          if (i != j && ROB_IDX_WIDTH'(i) != next[j] && live_slots[i] && id[i] == id[j]) begin
            chain_ok[j] = chain_ok[j] &&
                !(slot_older(order, j, i) && slot_older(order, i, int'(next[j])));
          end
        end
      end
    end
    for (int s = 0; s < ROB_DEPTH; s++) begin
      slot_source_ok[s] = 1'b1;
      if (src[s] == SRC_FWD && state[s] == SLOT_WAIT) begin
        slot_source_ok[s] = (fwd_state[src_entry[s]] == FWD_COPY
            || fwd_state[src_entry[s]] == FWD_FLIGHT) && fwd_rob[src_entry[s]] == ROB_IDX_WIDTH'(s);
      end
      if (src[s] == SRC_FWD && state[s] == SLOT_READY) begin
        slot_source_ok[s] = fwd_state[src_entry[s]] == FWD_FULL
            && fwd_rob[src_entry[s]] == ROB_IDX_WIDTH'(s);
      end
    end
    fwd_free = '0;
    for (int e = 0; e < FWD_DEPTH; e++) begin
      fwd_free = fwd_free + FwdCountWidth'(fwd_state[e] == FWD_FREE);
      case (fwd_state[e])
        FWD_COPY, FWD_FLIGHT: begin
          entry_ok[e] = state[fwd_rob[e]] == SLOT_WAIT && src[fwd_rob[e]] == SRC_FWD
              && src_entry[fwd_rob[e]] == FwdIdxWidth'(e);
        end
        FWD_FULL: begin
          entry_ok[e] = (state[fwd_rob[e]] == SLOT_READY && src[fwd_rob[e]] == SRC_FWD
              && src_entry[fwd_rob[e]] == FwdIdxWidth'(e)) || (inflight_valid
              && inflight_src == SRC_FWD && inflight_entry == FwdIdxWidth'(e));
        end
        default: entry_ok[e] = 1'b1;
      endcase
      entry_ok[e] = entry_ok[e] && ((fwd_state[e] == FWD_FLIGHT)
          == (copy_data_valid && flight_entry == FwdIdxWidth'(e)));
    end
  end

  // The assertions sample rst_n on the clock, while the flops use it asynchronously.
  // verilator lint_off SYNCASYNCNET
  // verilog_format: off
  alloc_needs_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid |-> alloc_ok && state[alloc_slot] == SLOT_FREE);

  send_only_oldest_of_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    send_valid |-> !hold[send_slot]);

  send_only_completed :
  assert property (@(posedge clk) disable iff (!rst_n)
    send_ram |-> state[send_slot] == SLOT_READY);

  pick_still_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid_q |-> eligible[pick_q]);

  pick_onehot_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_onehot_q == (pick_valid_q ? ROB_DEPTH'(1) << pick_q : '0));

  pick_one_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(oldest) && (pick_found == (oldest != '0)));

  send_oldest_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    send_ram |-> !any_older(eligible & ~bypass_release_q, pick_q));

  bypass_oldest_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    bypass |-> !any_older(eligible, bypass_slot));

  alloc_youngest :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid |=> !any_younger(live_slots, $past(alloc_slot)));

  one_predecessor :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(pred_match));

  credit_matches_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
    credit == ((out_count + OutCountWidth'(inflight_valid)) < OutCountWidth'(OutDepth)));

  send_or_bypass :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(send_ram && bypass));

  out_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_push |-> !out_full);

  copy_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_data_valid |-> fwd_state[flight_entry] == FWD_FLIGHT);

  flight_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_data_valid
      |-> flight_rob == fwd_rob[flight_entry] && flight_onehot == (ROB_DEPTH'(1) << flight_rob));

  r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_valid && !r_ready |=> r_valid && $stable(out_head));

  lines_on_distinct_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_line[0].valid && rd_line[1].valid |-> rd_line[0].rob != rd_line[1].rob);

  for (genvar p = 0; p < NUM_PC; p++) begin : g_check
    line_returns_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_line[p].valid
        |-> state[rd_line[p].rob] == SLOT_WAIT && src[rd_line[p].rob] != SRC_FWD);

    forward_returns_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      fwd[p].valid
        |-> fwd_ready[p] && state[fwd[p].rob] == SLOT_WAIT && src[fwd[p].rob] != SRC_FWD);

    for (genvar q = 0; q < NUM_PC; q++) begin : g_pair
      line_not_also_forwarded :
      assert property (@(posedge clk) disable iff (!rst_n)
        rd_line[p].valid && fwd[q].valid |-> rd_line[p].rob != fwd[q].rob);
    end
  end
  known_slot_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    spare_state == '0);

  order_transitive :
  assert property (@(posedge clk) disable iff (!rst_n)
    order_ok);

  hold_while_older_of_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    (hold & live_slots) == (older_of_id & live_slots));

  tail_is_youngest_of_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tail & live_slots) == (~younger_of_id & live_slots));

  next_is_following_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    chain_ok == '1);

  forward_slot_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_source_ok == '1);

  forward_entry_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_ok == '1);

  forward_ready_within_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    FwdCountWidth'($countones(fwd_ready_q)) <= fwd_free);

  r_queue_within_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    CreditWidth'(out_count) + CreditWidth'(inflight_valid) <= CreditWidth'(OutDepth));
  // verilog_format: on
  // verilator lint_on SYNCASYNCNET

endmodule
