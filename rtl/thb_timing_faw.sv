module thb_timing_faw
  import thb_pkg::*;
#(
    parameter int unsigned WIDTH = LONG_TIMING_WIDTH + 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [NUM_SLOTS-1:0][WIDTH-1:0] after_faw,
    input  logic [NUM_SLOTS-1:0]            act_hit,
    output logic [NUM_SLOTS-1:0]            ok,
    output logic [    WIDTH-1:0]            oldest_wait
);

  localparam int unsigned WINDOW_ACTS = 4;
  localparam int unsigned INDEX_WIDTH = $clog2(WINDOW_ACTS);

  // The last four ACTs sit in a ring, each entry counting down to the slot at which its ACT leaves
  // the window. An ACT overwrites the oldest entry alone. As in the counters, the ACT hits are
  // registered and update the ring a cycle later, with the ok bits of both outcomes registered
  // beside them, so the issue path ends at a flop.
  logic [WINDOW_ACTS-1:0][WIDTH-1:0] window_last;
  logic [WINDOW_ACTS-1:0][WIDTH-1:0] window;
  logic [INDEX_WIDTH-1:0]            oldest_last;
  logic [INDEX_WIDTH-1:0]            oldest;
  logic [INDEX_WIDTH-1:0]            second;
  logic [  NUM_SLOTS-1:0]            act_hit_q;
  logic [  NUM_SLOTS-1:0]            idle_ok;
  logic [  NUM_SLOTS-1:0]            shift_ok;
  logic [  NUM_SLOTS-1:0]            idle_ok_q;
  logic [  NUM_SLOTS-1:0]            shift_ok_q;
  logic [      WIDTH-1:0]            newest;
  logic                              act;

  // the ring after the ACT of the last cycle
  always_comb begin
    act    = act_hit_q != '0;
    newest = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      newest = newest | (after_faw[s] & {WIDTH{act_hit_q[s]}});
    end
    for (int i = 0; i < WINDOW_ACTS; i++) begin
      logic [WIDTH-1:0] step;
      step      = (window_last[i] > WIDTH'(NUM_SLOTS)) ? window_last[i] - WIDTH'(NUM_SLOTS) : '0;
      window[i] = (act && (oldest_last == INDEX_WIDTH'(i))) ? newest : step;
    end
    oldest = act ? oldest_last + 1'b1 : oldest_last;
    ok     = act ? shift_ok_q : idle_ok_q;
  end

  // ok bits of the next cycle, without and with an ACT
  assign second = oldest + 1'b1;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      idle_ok[s]  = window[oldest] <= WIDTH'(s + NUM_SLOTS);
      shift_ok[s] = window[second] <= WIDTH'(s + NUM_SLOTS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_last <= '0;
      oldest_last <= '0;
      act_hit_q   <= '0;
      idle_ok_q   <= '1;
      shift_ok_q  <= '1;
    end else begin
      window_last <= window;
      oldest_last <= oldest;
      act_hit_q   <= act_hit;
      idle_ok_q   <= idle_ok;
      shift_ok_q  <= shift_ok;
    end
  end

  assign oldest_wait = window[oldest];

`ifndef SYNTHESIS
  // assertions sample rst_n on the clock, the flops use it asynchronously
  // verilator lint_off SYNCASYNCNET
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_check
    a_ok_matches_window :
    assert property (@(posedge clk) disable iff (!rst_n) ok[s] == (oldest_wait <= WIDTH'(s)));

    a_fifth_act_waits :
    assert property (@(posedge clk) disable iff (!rst_n) act_hit[s] |-> ok[s]);
  end

  a_one_act :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(act_hit));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
