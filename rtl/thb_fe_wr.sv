module thb_fe_wr
  import thb_pkg::*;
#(
    parameter thb_cfg_t    CFG      = THB_CFG_DEFAULT,
    parameter int unsigned ID_WIDTH = 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               live,
    input  thb_map_t                           map,
    input  logic                               refuse,
    input  logic                               aw_valid,
    output logic                               aw_ready,
    input  logic          [      ID_WIDTH-1:0] aw_id,
    input  logic          [AXI_ADDR_WIDTH-1:0] aw_addr,
    input  logic          [               7:0] aw_len,
    input  logic          [               2:0] aw_size,
    input  logic          [               1:0] aw_burst,
    input  logic                               w_valid,
    output logic                               w_ready,
    input  logic          [AXI_DATA_WIDTH-1:0] w_data,
    input  logic          [AXI_STRB_WIDTH-1:0] w_strb,
    input  logic                               w_last,
    output logic                               b_valid,
    input  logic                               b_ready,
    output logic          [      ID_WIDTH-1:0] b_id,
    output logic          [               1:0] b_resp,
    input  logic                               wdb_ok,
    input  logic          [ WDB_IDX_WIDTH-1:0] wdb_slot,
    output logic                               wdb_alloc,
    output thb_wdb_line_t                      wdb_line,
    output thb_wr_req_t                        wr_req,
    output logic          [        NUM_PC-1:0] wr_req_valid,
    input  logic          [        NUM_PC-1:0] wr_req_ready,
    output logic                               empty
);

  localparam int unsigned AtomBytes = LINE_BYTES / ATOMS_PER_LINE;
  localparam int unsigned BankWidth = $clog2(CFG.NUM_BANKS);
  localparam int unsigned MappedBits = $clog2(NUM_PC) + LINE_COL_WIDTH + BankWidth + CFG.ROW_WIDTH;
  // Every beat of a burst lies in one 4 KB page, so the start address decides the capacity check.
  localparam int unsigned CapacityBits = LINE_OFFSET_WIDTH + MappedBits;
  localparam int unsigned BurstCountWidth = $clog2(AW_QUEUE_DEPTH + 1);
  localparam int unsigned QueueCountWidth = $clog2(AW_QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [ID_WIDTH-1:0]       id;
    logic [AXI_ADDR_WIDTH-1:0] addr;
    logic [7:0]                len;
    logic [2:0]                size;
    logic [1:0]                burst;
    logic [1:0]                resp;
  } burst_t;

  typedef struct packed {
    logic [ID_WIDTH-1:0] id;
    logic [1:0]          resp;
  } response_t;

  // bursts accepted and not yet answered
  logic      [BurstCountWidth-1:0] bursts;
  logic                            aw_take;
  logic                            b_take;

  // AW queue
  burst_t                          aw_entry;
  burst_t                          head;
  logic                            head_valid;
  logic                            head_load;
  logic                            head_done;
  // verilator lint_off UNUSEDSIGNAL
  // the AW queue is steered by the burst count and the B queue by its empty flag, and only the
  // lane fields of the incoming burst are read
  burst_t                          incoming;
  logic                            aw_empty;
  logic                            aw_full;
  logic      [QueueCountWidth-1:0] b_count;
  logic                            b_full;
  // verilator lint_on UNUSEDSIGNAL

  // W beat
  logic      [                7:0] beat;
  logic      [ AXI_ADDR_WIDTH-1:0] beat_addr;
  logic      [ AXI_ADDR_WIDTH-1:0] saved_addr;
  logic      [ AXI_ADDR_WIDTH-1:0] next_addr;
  logic      [     LINE_BYTES-1:0] beat_lanes;
  logic      [     LINE_BYTES-1:0] next_lanes;
  logic      [     LINE_BYTES-1:0] lanes_q;
  logic      [ AXI_ADDR_WIDTH-1:0] lanes_addr;
  logic      [                7:0] lanes_len;
  logic      [                2:0] lanes_size;
  logic      [                1:0] lanes_burst;
  // verilator lint_off UNUSEDSIGNAL
  // the lanes instance runs one beat ahead and only its byte lanes are kept
  logic      [ AXI_ADDR_WIDTH-1:0] lanes_next_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic      [ AXI_STRB_WIDTH-1:0] strb;
  logic      [ ATOMS_PER_LINE-1:0] atoms;
  logic      [ ATOMS_PER_LINE-1:0] full;
  logic                            map_pc;
  logic      [ MAX_BANK_WIDTH-1:0] map_bank;
  logic      [  MAX_ROW_WIDTH-1:0] map_row;
  logic      [ LINE_COL_WIDTH-1:0] map_col;
  logic                            beat_last;
  logic                            beat_local;
  logic                            w_take;

  // request register
  logic                            req_valid;
  logic                            req_send;
  logic                            req_last;
  logic                            req_done;
  response_t                       req_response;
  response_t                       b_head;
  logic                            b_empty;

  // outstanding bursts
  assign aw_take  = aw_valid && aw_ready;
  assign b_take   = b_valid && b_ready;
  assign aw_ready = live && (bursts < BurstCountWidth'(AW_QUEUE_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts <= '0;
    end else begin
      bursts <= bursts + BurstCountWidth'(aw_take) - BurstCountWidth'(b_take);
    end
  end

  always_comb begin
    aw_entry.id    = aw_id;
    aw_entry.addr  = aw_addr;
    aw_entry.len   = aw_len;
    aw_entry.size  = aw_size;
    aw_entry.burst = aw_burst;
    if ((aw_addr >> CapacityBits) != '0) begin
      aw_entry.resp = AXI_RESP_DECERR;
    end else if (refuse) begin
      aw_entry.resp = AXI_RESP_SLVERR;
    end else begin
      aw_entry.resp = AXI_RESP_OKAY;
    end
  end

  // the head is the burst in the W stage
  assign head_done = w_take && beat_last;

  thb_fe_burst_queue #(
      .DEPTH  (AW_QUEUE_DEPTH),
      .entry_t(burst_t)
  ) u_aw_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (aw_take),
      .push_data  (aw_entry),
      .done       (head_done),
      .head       (head),
      .head_valid (head_valid),
      .head_load  (head_load),
      .next_head  (incoming),
      .queue_empty(aw_empty),
      .queue_full (aw_full)
  );

  // beat address, strobes and map
  assign beat_addr = (beat == '0) ? head.addr : saved_addr;

  thb_fe_beat u_beat (
      .addr     (beat_addr),
      .len      (head.len),
      .size     (head.size),
      .burst    (head.burst),
      .next_addr(next_addr),
      .lanes    (beat_lanes)
  );

  // The byte lanes of the next beat are registered when a beat is taken or a burst is loaded,
  // to keep the lane decode off the path from the beat counter to the WDB count.
  always_comb begin
    if (head_load) begin
      lanes_addr  = incoming.addr;
      lanes_len   = incoming.len;
      lanes_size  = incoming.size;
      lanes_burst = incoming.burst;
    end else begin
      lanes_addr  = next_addr;
      lanes_len   = head.len;
      lanes_size  = head.size;
      lanes_burst = head.burst;
    end
  end

  thb_fe_beat u_lanes (
      .addr     (lanes_addr),
      .len      (lanes_len),
      .size     (lanes_size),
      .burst    (lanes_burst),
      .next_addr(lanes_next_addr),
      .lanes    (next_lanes)
  );

  always_ff @(posedge clk) begin
    if (head_load || w_take) begin
      lanes_q <= next_lanes;
    end
  end

  thb_fe_map #(
      .CFG(CFG)
  ) u_map (
      .map      (map),
      .line_addr(beat_addr[AXI_ADDR_WIDTH-1:LINE_OFFSET_WIDTH]),
      .pc       (map_pc),
      .bank     (map_bank),
      .row      (map_row),
      .col      (map_col)
  );

  // Strobes outside the lanes of a narrow or unaligned beat are dropped.
  always_comb begin
    strb = w_strb & lanes_q;
    for (int a = 0; a < ATOMS_PER_LINE; a++) begin
      atoms[a] = |strb[a*AtomBytes+:AtomBytes];
      full[a]  = &strb[a*AtomBytes+:AtomBytes];
    end
  end

  // accept one beat a cycle
  always_comb begin
    req_done      = req_valid && (!req_send || wr_req_ready[wr_req.pc]);
    w_ready       = live && head_valid && wdb_ok && (!req_valid || req_done);
    w_take        = w_valid && w_ready;
    beat_last     = (beat == head.len);
    beat_local    = (head.resp != AXI_RESP_OKAY) || (atoms == '0);
    wdb_alloc     = w_take && !beat_local;
    wdb_line.data = w_data;
    wdb_line.strb = strb;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat       <= '0;
      saved_addr <= '0;
      req_valid  <= 1'b0;
      req_send   <= 1'b0;
      req_last   <= 1'b0;
    end else begin
      if (w_take) begin
        beat       <= beat_last ? '0 : beat + 1'b1;
        saved_addr <= next_addr;
        req_valid  <= 1'b1;
        req_send   <= !beat_local;
        req_last   <= beat_last;
      end else if (req_done) begin
        req_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_take) begin
      wr_req.pc         <= map_pc;
      wr_req.bank       <= map_bank;
      wr_req.row        <= map_row;
      wr_req.col        <= map_col;
      wr_req.atoms      <= atoms;
      wr_req.full       <= full;
      wr_req.wdb        <= wdb_slot;
      req_response.id   <= head.id;
      req_response.resp <= head.resp;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PC; p++) begin
      wr_req_valid[p] = req_valid && req_send && (wr_req.pc == p[0]);
    end
  end

  // B queue, in AW order
  thb_fe_fifo #(
      .DEPTH  (AW_QUEUE_DEPTH),
      .entry_t(response_t)
  ) u_b_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (req_done && req_last),
      .push_data(req_response),
      .pop      (b_take),
      .head     (b_head),
      .empty    (b_empty),
      .full     (b_full),
      .count    (b_count)
  );

  assign b_valid = !b_empty;
  assign b_id = b_head.id;
  assign b_resp = b_head.resp;
  assign empty = (bursts == '0);

  // The assertions sample rst_n on the clock, while the flops use it asynchronously.
  // verilator lint_off SYNCASYNCNET
  // verilog_format: off
  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_done |=> req_valid && $stable({wr_req, req_send}));

  request_atoms :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_send |-> wr_req.atoms != '0 && (wr_req.full & ~wr_req.atoms) == '0);

  lanes_of_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid |-> lanes_q == beat_lanes);

  w_last_matches_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_take |-> w_last == beat_last);

  aw_master_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_valid && !aw_ready
      |=> aw_valid && $stable({aw_id, aw_addr, aw_len, aw_size, aw_burst}));

  w_master_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_valid && !w_ready |=> w_valid && $stable({w_data, w_strb, w_last}));

  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_valid && !b_ready |=> b_valid && $stable(b_head));

  beat_within_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid ? beat <= head.len : beat == '0);
  // verilog_format: on
  // verilator lint_on SYNCASYNCNET

endmodule
