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
  // the window. An ACT overwrites the oldest entry alone, so the late ACT select drives one entry
  // rather than shifting all four.
  logic [WINDOW_ACTS-1:0][WIDTH-1:0] window;
  logic [WINDOW_ACTS-1:0][WIDTH-1:0] step;
  logic [WINDOW_ACTS-1:0][WIDTH-1:0] window_next;
  logic [INDEX_WIDTH-1:0]            oldest;
  logic [INDEX_WIDTH-1:0]            second;
  logic [  NUM_SLOTS-1:0]            idle_ok;
  logic [  NUM_SLOTS-1:0]            shift_ok;
  logic [  NUM_SLOTS-1:0]            ok_next;
  logic [      WIDTH-1:0]            newest;
  logic                              act;

  assign second = oldest + 1'b1;

  always_comb begin
    for (int i = 0; i < WINDOW_ACTS; i++) begin
      step[i] = (window[i] > WIDTH'(NUM_SLOTS)) ? window[i] - WIDTH'(NUM_SLOTS) : '0;
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      idle_ok[s]  = window[oldest] <= WIDTH'(s + NUM_SLOTS);
      shift_ok[s] = window[second] <= WIDTH'(s + NUM_SLOTS);
    end
  end

  // late select
  always_comb begin
    act    = act_hit != '0;
    newest = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      newest = newest | (after_faw[s] & {WIDTH{act_hit[s]}});
    end
    for (int i = 0; i < WINDOW_ACTS; i++) begin
      window_next[i] = (act && (oldest == INDEX_WIDTH'(i))) ? newest : step[i];
    end
    ok_next = act ? shift_ok : idle_ok;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window <= '0;
      oldest <= '0;
      ok     <= '1;
    end else begin
      window <= window_next;
      oldest <= act ? second : oldest;
      ok     <= ok_next;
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
