module thb_fe_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter type entry_t = logic
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         push,
    input  entry_t                       push_data,
    input  logic                         pop,
    output entry_t                       head,
    output logic                         empty,
    output logic                         full,
    output logic   [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(DEPTH - 1);

  entry_t                slots  [DEPTH];
  logic   [PtrWidth-1:0] wr_ptr;
  logic   [PtrWidth-1:0] rd_ptr;

  // pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == LastPtr) ? '0 : wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= (rd_ptr == LastPtr) ? '0 : rd_ptr + 1'b1;
      end
      count <= count + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // storage
  always_ff @(posedge clk) begin
    if (push) begin
      slots[wr_ptr] <= push_data;
    end
  end

  if (DEPTH == (1 << PtrWidth)) begin : g_full_range
    assign head = slots[rd_ptr];
  end else begin : g_clamped
    // the clamp keeps the read inside the array when the depth is not a power of two
    assign head = slots[(rd_ptr>LastPtr)?LastPtr : rd_ptr];
  end

  assign empty = (count == '0);
  assign full  = (count == CountWidth'(DEPTH));

  // The assertions sample rst_n on the clock, while the flops use it asynchronously.
  // verilator lint_off SYNCASYNCNET
  // verilog_format: off
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    push |-> !full || pop);

  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop |-> !empty);

  // the count check is constant where the depth is one below a power of two
  // verilator lint_off CMPCONST
  pointers_match_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(count) <= DEPTH && 32'(rd_ptr) < DEPTH && 32'(wr_ptr) == (32'(rd_ptr) + 32'(count)) % DEPTH);
  // verilator lint_on CMPCONST
  // verilog_format: on
  // verilator lint_on SYNCASYNCNET

endmodule
