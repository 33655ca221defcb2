module thb_timing_counter
  import thb_pkg::*;
#(
    parameter int unsigned                   WIDTH       = LONG_TIMING_WIDTH + 1,
    parameter int unsigned                   NUM_OPTIONS = 2,
    parameter int unsigned                   NUM_LIMITS  = NUM_SLOTS,
    parameter int unsigned                   SOON_SLOTS  = 5,
    parameter int unsigned                   RESET_WAIT  = 0,
    parameter logic        [NUM_OPTIONS-1:0] GIVEN_FITS  = '0
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [NUM_OPTIONS-1:0][     WIDTH-1:0] option_wait,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [NUM_OPTIONS-1:0][NUM_LIMITS-1:0] option_fits,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [NUM_OPTIONS-1:0][     WIDTH-1:0] option_wait_last,
    input  logic [NUM_OPTIONS-1:0][     WIDTH-1:0] option_until_last,
    input  logic [NUM_OPTIONS-1:0]                 option_hit,
    output logic [      WIDTH-1:0]                 wait_slots,
    output logic [ NUM_LIMITS-1:0]                 ok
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

  // the last wait is one cycle above the reset wait, so that the first cycle shows RESET_WAIT
  localparam logic [WIDTH-1:0] RESET_LAST = (RESET_WAIT == 0) ? '0 : WIDTH'(RESET_WAIT + NUM_SLOTS);

  logic [      WIDTH-1:0]                 wait_last;
  logic [NUM_OPTIONS-1:0]                 hit_q;
  logic [ NUM_LIMITS-1:0]                 idle_ok_q;
  logic [NUM_OPTIONS-1:0][NUM_LIMITS-1:0] option_ok_q;
  logic [      WIDTH-1:0]                 step_last;
  logic [NUM_OPTIONS-1:0][     WIDTH-1:0] option_next;
  logic [NUM_OPTIONS-1:0][NUM_LIMITS-1:0] option_ok;
  logic [ NUM_LIMITS-1:0]                 step_ok;

  // The hits of the last cycle are registered and select the wait and the ok bits only now, so
  // the issue path ends at a flop. Each option is formed from the last wait and the option of the
  // last cycle, and option_wait_last must hold option_wait of the last cycle.
  assign step_last = (wait_last > WIDTH'(NUM_SLOTS)) ? wait_last - WIDTH'(NUM_SLOTS) : '0;

  always_comb begin
    wait_slots = (hit_q == '0) ? step_last : '0;
    for (int i = 0; i < NUM_OPTIONS; i++) begin
      option_next[i] = (wait_last > option_until_last[i]) ? step_last : option_wait_last[i];
      wait_slots     = wait_slots | (option_next[i] & {WIDTH{hit_q[i]}});
    end
  end

  // ok bits, chosen by the hits of the last cycle
  always_comb begin
    ok = (hit_q == '0) ? idle_ok_q : '0;
    for (int i = 0; i < NUM_OPTIONS; i++) begin
      ok = ok | (option_ok_q[i] & {NUM_LIMITS{hit_q[i]}});
    end
  end

  // ok bits of the next cycle
  // The caller gives the limit compares of an option that it can form faster than the counter.
  always_comb begin
    for (int k = 0; k < NUM_LIMITS; k++) begin
      step_ok[k] = wait_slots <= limit(k) + WIDTH'(NUM_SLOTS);
    end
    for (int i = 0; i < NUM_OPTIONS; i++) begin
      for (int k = 0; k < NUM_LIMITS; k++) begin
        logic fits;
        fits = GIVEN_FITS[i] ? option_fits[i][k] : option_wait[i] <= limit(k);
        option_ok[i][k] = step_ok[k] && fits;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_last   <= RESET_LAST;
      hit_q       <= '0;
      idle_ok_q   <= RESET_OK;
      option_ok_q <= '0;
    end else begin
      wait_last   <= wait_slots;
      hit_q       <= option_hit;
      idle_ok_q   <= step_ok;
      option_ok_q <= option_ok;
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
    assert property (@(posedge clk) disable iff (!rst_n)
        option_until_last[i] == option_wait_last[i] + WIDTH'(NUM_SLOTS));

    for (genvar k = 0; k < NUM_LIMITS; k++) begin : g_fits
      a_fits :
      assert property (@(posedge clk) disable iff (!rst_n)
          !GIVEN_FITS[i] || (option_fits[i][k] == (option_wait[i] <= limit(
          k
      ))));
    end

    a_option_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        option_hit[i] |=> option_wait_last[i] == $past(
        option_wait[i]
    ));
  end

  a_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(option_hit));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
