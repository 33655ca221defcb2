module thb_fe_burst_queue #(
    parameter int unsigned DEPTH = 8,
    parameter type entry_t = logic
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   push,
    input  entry_t push_data,
    input  logic   done,
    output entry_t head,
    output logic   head_valid,
    output logic   head_load,
    output entry_t next_head,
    output logic   queue_empty,
    output logic   queue_full
);

  // verilator lint_off UNUSEDSIGNAL
  // the queue is steered by its full and empty flags alone
  logic   [$clog2(DEPTH)-1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL
  entry_t                     queue_head;

  // the head register holds one burst, the queue the rest
  assign head_load = !head_valid || done;

  thb_fe_fifo #(
      .DEPTH  (DEPTH - 1),
      .entry_t(entry_t)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push && !(head_load && queue_empty)),
      .push_data(push_data),
      .pop      (head_load && !queue_empty),
      .head     (queue_head),
      .empty    (queue_empty),
      .full     (queue_full),
      .count    (queue_count)
  );

  // an empty queue passes a new burst straight to the head
  assign next_head = queue_empty ? push_data : queue_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (head_load) begin
      head_valid <= !queue_empty || push;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head <= next_head;
    end
  end

  // The assertions sample rst_n on the clock, while the flops use it asynchronously.
  // verilator lint_off SYNCASYNCNET
  // verilog_format: off
  push_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    push |-> !queue_full);

  done_with_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> head_valid);

  push_reaches_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    push |=> head_valid);

  head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && !done |=> head_valid && $stable(head));

  queue_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    !head_valid |-> queue_empty);
  // verilog_format: on
  // verilator lint_on SYNCASYNCNET

endmodule
