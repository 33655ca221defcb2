module thb_timing_counter
  import thb_pkg::*;
#(
    parameter int unsigned WIDTH       = LONG_TIMING_WIDTH + 1,
    parameter int unsigned NUM_OPTIONS = 2,
    parameter int unsigned NUM_LIMITS  = NUM_SLOTS,
    parameter int unsigned SOON_SLOTS  = 5,
    parameter int unsigned RESET_WAIT  = 0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [NUM_OPTIONS-1:0][WIDTH-1:0] option_wait,
    input  logic [NUM_OPTIONS-1:0][WIDTH-1:0] option_until,
    input  logic [NUM_OPTIONS-1:0]            option_hit,
    output logic [      WIDTH-1:0]            wait_slots,
    output logic [ NUM_LIMITS-1:0]            ok
);

  // ok[s] is wait_slots <= s, and the optional last bit is wait_slots <= SOON_SLOTS
  function automatic logic [WIDTH-1:0] limit(input int unsigned index);
    return (index < NUM_SLOTS) ? WIDTH'(index) : WIDTH'(SOON_SLOTS);
  endfunction

  function automatic logic [NUM_LIMITS-1:0] reset_ok();
    logic [NUM_LIMITS-1:0] result;
    for (int k = 0; k < NUM_LIMITS; k++) begin
      result[k] = int'(RESET_WAIT) <= int'(limit(k));
    end
    return result;
  endfunction

  localparam logic [NUM_LIMITS-1:0] RESET_OK = reset_ok();

  logic [      WIDTH-1:0]                 step;
  logic [ NUM_LIMITS-1:0]                 step_ok;
  logic [NUM_OPTIONS-1:0][     WIDTH-1:0] option_next;
  logic [NUM_OPTIONS-1:0][NUM_LIMITS-1:0] option_ok;
  logic [      WIDTH-1:0]                 wait_next;
  logic [ NUM_LIMITS-1:0]                 ok_next;

  // countdown by one cycle
  assign step = (wait_slots > WIDTH'(NUM_SLOTS)) ? wait_slots - WIDTH'(NUM_SLOTS) : '0;

  // every outcome ahead of the issue decode
  // option_until is option_wait + 2, so the flop is compared without first stepping it, and the ok
  // bits are taken from the flop and the option separately.
  always_comb begin
    for (int k = 0; k < NUM_LIMITS; k++) begin
      step_ok[k] = wait_slots <= limit(k) + WIDTH'(NUM_SLOTS);
    end
    for (int i = 0; i < NUM_OPTIONS; i++) begin
      option_next[i] = (wait_slots > option_until[i]) ? step : option_wait[i];
      for (int k = 0; k < NUM_LIMITS; k++) begin
        option_ok[i][k] = step_ok[k] && (option_wait[i] <= limit(k));
      end
    end
  end

  // late select
  always_comb begin
    wait_next = (option_hit == '0) ? step : '0;
    ok_next   = (option_hit == '0) ? step_ok : '0;
    for (int i = 0; i < NUM_OPTIONS; i++) begin
      wait_next = wait_next | (option_next[i] & {WIDTH{option_hit[i]}});
      ok_next   = ok_next | (option_ok[i] & {NUM_LIMITS{option_hit[i]}});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_slots <= WIDTH'(RESET_WAIT);
      ok         <= RESET_OK;
    end else begin
      wait_slots <= wait_next;
      ok         <= ok_next;
    end
  end

`ifndef SYNTHESIS
  // assertions sample rst_n on the clock, the flops use it asynchronously
  // verilator lint_off SYNCASYNCNET
  for (genvar k = 0; k < NUM_LIMITS; k++) begin : g_ok_check
    a_ok_matches_wait :
    assert property (@(posedge clk) disable iff (!rst_n) ok[k] == (wait_slots <= limit(k)));
  end

  for (genvar i = 0; i < NUM_OPTIONS; i++) begin : g_until_check
    a_until :
    assert property (@(posedge clk) disable iff (!rst_n) option_until[i] == option_wait[i] + WIDTH'(NUM_SLOTS));
  end

  a_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(option_hit));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
