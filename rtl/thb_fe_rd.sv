module thb_fe_rd
  import thb_pkg::*;
#(
    parameter thb_cfg_t    CFG      = THB_CFG_DEFAULT,
    parameter int unsigned ID_WIDTH = 8
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             live,
    input  thb_map_t                         map,
    input  logic                             refuse,
    input  logic                             ar_valid,
    output logic                             ar_ready,
    input  logic        [      ID_WIDTH-1:0] ar_id,
    input  logic        [AXI_ADDR_WIDTH-1:0] ar_addr,
    input  logic        [               7:0] ar_len,
    input  logic        [               2:0] ar_size,
    input  logic        [               1:0] ar_burst,
    input  logic                             rob_ok,
    input  logic        [ ROB_IDX_WIDTH-1:0] rob_slot,
    output logic                             rob_alloc,
    output logic        [      ID_WIDTH-1:0] rob_id,
    output logic                             rob_last,
    output logic                             rob_local,
    output logic        [               1:0] rob_resp,
    output thb_rd_req_t                      rd_req,
    output logic        [        NUM_PC-1:0] rd_req_valid,
    input  logic        [        NUM_PC-1:0] rd_req_ready,
    output logic                             empty
);

  localparam int unsigned AtomBytes = LINE_BYTES / ATOMS_PER_LINE;
  localparam int unsigned BankWidth = $clog2(CFG.NUM_BANKS);
  localparam int unsigned MappedBits = $clog2(NUM_PC) + LINE_COL_WIDTH + BankWidth + CFG.ROW_WIDTH;
  // Every beat of a burst lies in one 4 KB page, so the start address decides the capacity check.
  localparam int unsigned CapacityBits = LINE_OFFSET_WIDTH + MappedBits;

  typedef struct packed {
    logic [ID_WIDTH-1:0]       id;
    logic [AXI_ADDR_WIDTH-1:0] addr;
    logic [7:0]                len;
    logic [2:0]                size;
    logic [1:0]                burst;
    logic [1:0]                resp;
  } burst_t;

  burst_t                      ar_entry;
  burst_t                      head;
  logic                        head_valid;
  logic                        ar_take;
  logic                        queue_empty;
  logic                        queue_full;
  // verilator lint_off UNUSEDSIGNAL
  // the splitter loads its own registers from the head alone
  logic                        head_load;
  burst_t                      next_head;
  // verilator lint_on UNUSEDSIGNAL
  logic                        pop;

  logic   [               7:0] beat;
  logic   [AXI_ADDR_WIDTH-1:0] beat_addr;
  logic   [AXI_ADDR_WIDTH-1:0] saved_addr;
  logic   [AXI_ADDR_WIDTH-1:0] next_addr;
  logic   [    LINE_BYTES-1:0] lanes;
  logic   [ATOMS_PER_LINE-1:0] atoms;
  logic                        map_pc;
  logic   [MAX_BANK_WIDTH-1:0] map_bank;
  logic   [ MAX_ROW_WIDTH-1:0] map_row;
  logic   [LINE_COL_WIDTH-1:0] map_col;

  logic                        req_valid;
  logic                        req_taken;
  logic                        advance;

  // AR queue, one entry short because the splitter holds a burst
  assign ar_ready = live && !queue_full;
  assign ar_take  = ar_valid && ar_ready;

  always_comb begin
    ar_entry.id    = ar_id;
    ar_entry.addr  = ar_addr;
    ar_entry.len   = ar_len;
    ar_entry.size  = ar_size;
    ar_entry.burst = ar_burst;
    if ((ar_addr >> CapacityBits) != '0) begin
      ar_entry.resp = AXI_RESP_DECERR;
    end else if (refuse) begin
      ar_entry.resp = AXI_RESP_SLVERR;
    end else begin
      ar_entry.resp = AXI_RESP_OKAY;
    end
  end

  // the head is the burst being split
  thb_fe_burst_queue #(
      .DEPTH  (AR_QUEUE_DEPTH),
      .entry_t(burst_t)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (ar_take),
      .push_data  (ar_entry),
      .done       (pop),
      .head       (head),
      .head_valid (head_valid),
      .head_load  (head_load),
      .next_head  (next_head),
      .queue_empty(queue_empty),
      .queue_full (queue_full)
  );

  // beat address, lanes and map
  assign beat_addr = (beat == '0) ? head.addr : saved_addr;

  thb_fe_beat u_beat (
      .addr     (beat_addr),
      .len      (head.len),
      .size     (head.size),
      .burst    (head.burst),
      .next_addr(next_addr),
      .lanes    (lanes)
  );

  always_comb begin
    for (int a = 0; a < ATOMS_PER_LINE; a++) begin
      atoms[a] = |lanes[a*AtomBytes+:AtomBytes];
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

  // beat split
  // Refused and out-of-range beats take a ROB slot but send no line request.
  always_comb begin
    req_taken = req_valid && rd_req_ready[rd_req.pc];
    rob_local = (head.resp != AXI_RESP_OKAY);
    rob_resp  = head.resp;
    rob_id    = head.id;
    rob_last  = (beat == head.len);
    advance   = head_valid && rob_ok && (rob_local || !req_valid || req_taken);
    rob_alloc = advance;
    pop       = advance && rob_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat       <= '0;
      saved_addr <= '0;
      req_valid  <= 1'b0;
    end else begin
      if (advance) begin
        beat       <= rob_last ? '0 : beat + 1'b1;
        saved_addr <= next_addr;
      end
      if (advance && !rob_local) begin
        req_valid <= 1'b1;
      end else if (req_taken) begin
        req_valid <= 1'b0;
      end
    end
  end

  // line request register
  always_ff @(posedge clk) begin
    if (advance && !rob_local) begin
      rd_req.pc    <= map_pc;
      rd_req.bank  <= map_bank;
      rd_req.row   <= map_row;
      rd_req.col   <= map_col;
      rd_req.atoms <= atoms;
      rd_req.rob   <= rob_slot;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PC; p++) begin
      rd_req_valid[p] = req_valid && (rd_req.pc == p[0]);
    end
  end

  assign empty = !head_valid && queue_empty && !req_valid;

  // The assertions sample rst_n on the clock, while the flops use it asynchronously.
  // verilator lint_off SYNCASYNCNET
  // verilog_format: off
  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_taken |=> req_valid && $stable(rd_req));

  request_has_atoms :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> rd_req.atoms != '0);

  ar_master_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_valid && !ar_ready
      |=> ar_valid && $stable({ar_id, ar_addr, ar_len, ar_size, ar_burst}));

  beat_within_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid ? beat <= head.len : beat == '0);
  // verilog_format: on
  // verilator lint_on SYNCASYNCNET

endmodule
