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
  localparam int unsigned TurnWidth = (NUM_PC > 1) ? $clog2(NUM_PC) : 1;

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

  // same-ID predecessor and selection
  logic                                               pred_found;
  logic        [ROB_IDX_WIDTH-1:0]                    pred_slot;
  logic        [    ROB_DEPTH-1:0]                    eligible;
  logic        [    ROB_DEPTH-1:0]                    eligible_above;
  logic        [ROB_IDX_WIDTH-1:0]                    rr_ptr;
  logic        [ROB_IDX_WIDTH-1:0]                    pick;
  logic                                               credit;
  logic                                               send_ram;
  logic                                               bypass;
  logic                                               bypass_pc;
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
  logic                                               fwd_release;
  logic        [FwdCountWidth-1:0]                    fwd_free_next;
  logic        [       NUM_PC-1:0]                    fwd_ready_q;
  logic        [    TurnWidth-1:0]                    fwd_turn;

  // lowest free slot
  always_comb begin
    alloc_ok   = 1'b0;
    alloc_slot = '0;
    for (int i = ROB_DEPTH - 1; i >= 0; i--) begin
      if (state[i] == SLOT_FREE) begin
        alloc_ok   = 1'b1;
        alloc_slot = ROB_IDX_WIDTH'(i);
      end
    end
  end

  // youngest beat of the same ID
  always_comb begin
    pred_found = 1'b0;
    pred_slot  = '0;
    for (int i = 0; i < ROB_DEPTH; i++) begin
      if (state[i] != SLOT_FREE && tail[i] && id[i] == alloc_id) begin
        pred_found = 1'b1;
        pred_slot  = ROB_IDX_WIDTH'(i);
      end
    end
  end

  // round-robin pick among ready heads
  always_comb begin
    for (int i = 0; i < ROB_DEPTH; i++) begin
      eligible[i] = (state[i] == SLOT_READY) && !hold[i];
    end
    eligible_above = eligible & ~((ROB_DEPTH'(2) << rr_ptr) - ROB_DEPTH'(1));
    pick = '0;
    for (int i = ROB_DEPTH - 1; i >= 0; i--) begin
      if (eligible[i]) begin
        pick = ROB_IDX_WIDTH'(i);
      end
    end
    for (int i = ROB_DEPTH - 1; i >= 0; i--) begin
      if (eligible_above[i]) begin
        pick = ROB_IDX_WIDTH'(i);
      end
    end
  end

  // A line goes straight to R only when nothing is queued ahead of it.
  always_comb begin
    credit = (OutCountWidth'(out_count) + OutCountWidth'(inflight_valid)) < OutCountWidth'(OutDepth);
    send_ram = live && credit && (eligible != '0);
    bypass = 1'b0;
    bypass_pc = 1'b0;
    if (!send_ram && out_empty && !inflight_valid) begin
      for (int p = NUM_PC - 1; p >= 0; p--) begin
        if (rd_line[p].valid && !hold[rd_line[p].rob]) begin
          bypass = 1'b1;
          bypass_pc = p[0];
        end
      end
    end
    send_valid = send_ram || bypass;
    send_slot  = send_ram ? pick : rd_line[bypass_pc].rob;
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
      rr_ptr    <= '0;
    end else begin
      if (alloc_valid) begin
        state[alloc_slot] <= alloc_local ? SLOT_READY : SLOT_WAIT;
        src[alloc_slot]   <= alloc_local ? SRC_ZERO : SRC_PC0;
        resp[alloc_slot]  <= alloc_resp;
        last[alloc_slot]  <= alloc_last;
        hold[alloc_slot]  <= pred_found && !(send_valid && send_slot == pred_slot);
        tail[alloc_slot]  <= 1'b1;
        if (pred_found) begin
          tail[pred_slot] <= 1'b0;
          next[pred_slot] <= alloc_slot;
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
        state[fwd_rob[flight_entry]] <= SLOT_READY;
      end

      if (send_valid) begin
        state[send_slot] <= SLOT_FREE;
        tail[send_slot]  <= 1'b0;
        if (!tail[send_slot]) begin
          hold[next[send_slot]] <= 1'b0;
        end
      end

      if (send_ram) begin
        rr_ptr <= pick;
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
        .raddr(pick),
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
        inflight_src   <= src[pick];
        inflight_entry <= src_entry[pick];
        inflight_resp  <= resp[pick];
        inflight_last  <= last[pick];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send_ram) begin
      inflight_id <= id[pick];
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
      out_push_data.id   = id[send_slot];
      out_push_data.data = rd_line[bypass_pc].data;
      out_push_data.resp = rd_line[bypass_pc].error ? AXI_RESP_SLVERR : resp[send_slot];
      out_push_data.last = last[send_slot];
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
      fwd_wdb      <= '0;
      fwd_rob      <= '0;
      flight_entry <= '0;
      fwd_ready_q  <= '0;
      fwd_turn     <= '0;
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

  out_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_push |-> !out_full);

  copy_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_data_valid |-> fwd_state[flight_entry] == FWD_FLIGHT);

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
  // verilog_format: on
  // verilator lint_on SYNCASYNCNET

endmodule
