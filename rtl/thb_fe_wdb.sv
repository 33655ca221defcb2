module thb_fe_wdb
  import thb_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                live,
    output logic                                alloc_ok,
    output logic          [  WDB_IDX_WIDTH-1:0] alloc_slot,
    input  logic                                alloc_valid,
    input  thb_wdb_line_t                       alloc_line,
    input  logic                                release_valid,
    input  logic          [  WDB_IDX_WIDTH-1:0] release_slot,
    input  logic          [      WDB_DEPTH-1:0] copy_pending,
    input  logic                                rd_valid,
    input  logic          [  WDB_IDX_WIDTH-1:0] rd_slot,
    output logic                                rd_ready,
    output logic                                rd_data_valid,
    input  logic                                copy_valid,
    input  logic          [  WDB_IDX_WIDTH-1:0] copy_slot,
    output logic                                copy_grant,
    output logic                                copy_data_valid,
    output thb_wdb_line_t                       rd_data,
    output logic          [WDB_COUNT_WIDTH-1:0] count,
    output logic                                empty
);

  localparam int unsigned LineBits = $bits(thb_wdb_line_t);

  logic [      WDB_DEPTH-1:0] used;
  logic [      WDB_DEPTH-1:0] held_for_copy;
  logic [      WDB_DEPTH-1:0] alloc_mask;
  logic [      WDB_DEPTH-1:0] release_mask;
  logic                       release_q;
  logic [  WDB_IDX_WIDTH-1:0] release_q_slot;
  logic [      WDB_DEPTH-1:0] freed;
  logic [      WDB_DEPTH-1:0] kept;
  logic [      WDB_DEPTH-1:0] used_next;
  logic [WDB_COUNT_WIDTH-1:0] kept_count;
  logic [WDB_COUNT_WIDTH-1:0] count_next;
  logic                       cmd_turn;
  logic                       cmd_grant;
  logic                       read_enable;
  logic [  WDB_IDX_WIDTH-1:0] read_slot;
  logic [       LineBits-1:0] ram_rdata;

  // lowest free slot
  always_comb begin
    alloc_ok   = 1'b0;
    alloc_slot = '0;
    for (int i = WDB_DEPTH - 1; i >= 0; i--) begin
      if (!used[i]) begin
        alloc_ok   = 1'b1;
        alloc_slot = WDB_IDX_WIDTH'(i);
      end
    end
  end

  // A release is taken a cycle late, so a forward arriving with it is already counted in
  // copy_pending. A released slot stays held while a forward copy from it is queued or in flight.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q      <= 1'b0;
      release_q_slot <= '0;
    end else begin
      release_q      <= release_valid;
      release_q_slot <= release_slot;
    end
  end

  // The allocated slot is always a free one, so the late alloc_valid is added after the
  // slots that stay used have been counted.
  always_comb begin
    alloc_mask = alloc_valid ? WDB_DEPTH'(1) << alloc_slot : '0;
    release_mask = release_q ? WDB_DEPTH'(1) << release_q_slot : '0;
    freed = (release_mask | held_for_copy) & ~copy_pending;
    kept = used & ~freed;
    used_next = kept | alloc_mask;
    kept_count = '0;
    for (int i = 0; i < WDB_DEPTH; i++) begin
      kept_count = kept_count + WDB_COUNT_WIDTH'(kept[i]);
    end
    count_next = kept_count + WDB_COUNT_WIDTH'(alloc_valid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used          <= '0;
      held_for_copy <= '0;
      count         <= '0;
    end else begin
      used          <= used_next;
      held_for_copy <= (held_for_copy | release_mask) & ~freed;
      count         <= count_next;
    end
  end

  assign empty = (count == '0);

  // read port, alternating between command path and forward copies when both wait
  assign rd_ready = live && (!copy_valid || cmd_turn);
  assign cmd_grant = rd_valid && rd_ready;
  assign copy_grant = copy_valid && !cmd_grant;
  assign read_enable = cmd_grant || copy_grant;
  assign read_slot = cmd_grant ? rd_slot : copy_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_turn        <= 1'b0;
      rd_data_valid   <= 1'b0;
      copy_data_valid <= 1'b0;
    end else begin
      if (cmd_grant) begin
        cmd_turn <= 1'b0;
      end else if (copy_grant && rd_valid) begin
        cmd_turn <= 1'b1;
      end
      rd_data_valid   <= cmd_grant;
      copy_data_valid <= copy_grant;
    end
  end

  thb_ram_1r1w #(
      .DEPTH(WDB_DEPTH),
      .WIDTH(LineBits)
  ) u_ram (
      .clk  (clk),
      .we   (alloc_valid),
      .waddr(alloc_slot),
      .wdata(alloc_line),
      .re   (read_enable),
      .raddr(read_slot),
      .rdata(ram_rdata)
  );

  assign rd_data = ram_rdata;

  // The assertions sample rst_n on the clock, while the flops use it asynchronously.
  // verilator lint_off SYNCASYNCNET
  // verilog_format: off
  alloc_needs_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid |-> alloc_ok);

  release_of_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> used[release_slot] && !held_for_copy[release_slot]
                      && !(release_q && release_q_slot == release_slot));

  read_of_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_enable |-> used[read_slot]);

  no_read_of_written_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_enable && alloc_valid |-> read_slot != alloc_slot);

  copy_only_from_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    (copy_pending & ~used) == '0);

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    count <= WDB_COUNT_WIDTH'(WDB_DEPTH));

  count_matches_used :
  assert property (@(posedge clk) disable iff (!rst_n)
    count == WDB_COUNT_WIDTH'($countones(used)));

  held_slot_used :
  assert property (@(posedge clk) disable iff (!rst_n)
    (held_for_copy & ~used) == '0);

  late_release_of_used_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_q |-> used[release_q_slot] && !held_for_copy[release_q_slot]);
  // verilog_format: on
  // verilator lint_on SYNCASYNCNET

endmodule
