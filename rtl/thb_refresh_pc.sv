module thb_refresh_pc
  import thb_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned INTERVAL_WIDTH = REFI_WIDTH + 2
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              run,
    input  logic                              clear,
    input  logic                              allow,
    input  logic                              flush,
    input  logic                              pull_enable,
    input  logic         [INTERVAL_WIDTH-1:0] interval,
    input  logic                              per_bank,
    input  logic signed  [    DEBT_WIDTH-1:0] limit,
    input  logic signed  [    DEBT_WIDTH-1:0] pull_in,
    input  logic         [  TIMING_WIDTH-1:0] tccd,
    input  logic         [     NUM_BANKS-1:0] bank_open,
    input  logic                              sched_idle,
    output logic                              next_valid,
    output thb_row_cmd_e                      next_cmd,
    output logic         [MAX_BANK_WIDTH-1:0] next_bank,
    input  logic                              issued,
    output logic         [     NUM_BANKS-1:0] block,
    output logic                              busy,
    output logic                              withdraw,
    output logic                              want,
    output logic                              due,
    output logic                              due_next,
    output logic                              urgent,
    output logic signed  [    DEBT_WIDTH-1:0] debt
);

  localparam int unsigned BANK_WIDTH = $clog2(NUM_BANKS);
  localparam int unsigned SETTLE_WIDTH = TIMING_WIDTH;
  localparam int unsigned REQUEST_WIDTH = $bits(thb_row_cmd_e) + MAX_BANK_WIDTH;
  localparam int unsigned QUIET_WIDTH = 4;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SETTLE,
    ST_CLOSE,
    ST_REFRESH
  } state_e;

  state_e                                             state;
  logic         [INTERVAL_WIDTH-1:0]                  count;
  logic                                               tick;
  logic         [INTERVAL_WIDTH-1:0]                  count_next;
  logic                                               refreshed;
  logic                                               per_bank_q;
  logic         [    BANK_WIDTH-1:0]                  target;
  logic         [     NUM_BANKS-1:0]                  round_done;
  logic         [     NUM_BANKS-1:0]                  pending_banks;
  logic         [     NUM_BANKS-1:0]                  closed_pending;
  logic         [    BANK_WIDTH-1:0]                  closed_pick;
  logic         [    BANK_WIDTH-1:0]                  any_pick;
  logic                                               closed_found;
  logic         [     NUM_BANKS-1:0][QUIET_WIDTH-1:0] closed_cycles;
  logic         [     NUM_BANKS-1:0]                  quiet;
  logic         [     NUM_BANKS-1:0]                  quiet_pending;
  logic         [    BANK_WIDTH-1:0]                  quiet_pick;
  logic                                               quiet_found;
  logic                                               targets_quiet;
  logic         [    BANK_WIDTH-1:0]                  start_target;
  logic                                               targets_closed;
  logic                                               pull_ok;
  logic                                               start;
  logic         [  SETTLE_WIDTH-1:0]                  settle;
  logic                                               target_open;
  logic                                               req_valid;
  thb_row_cmd_e                                       req_cmd;
  logic         [MAX_BANK_WIDTH-1:0]                  req_bank;
  logic                                               request_waiting;
  logic         [ REQUEST_WIDTH-1:0]                  request_prev;
  logic                                               raise;
  logic                                               lower;

  // interval timer
  assign count_next = count + INTERVAL_WIDTH'(NUM_SLOTS);
  assign tick = run && count_next >= interval;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (clear || tick) begin
      count <= '0;
    end else if (run) begin
      count <= count_next;
    end
  end

  // debt in commands
  assign refreshed = (state == ST_REFRESH) && issued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt <= '0;
    end else if (clear) begin
      debt <= '0;
    end else if (tick && !refreshed) begin
      debt <= debt + 1'b1;
    end else if (refreshed && !tick) begin
      debt <= debt - 1'b1;
    end
  end

  assign due = run && debt > 0;
  assign due_next = due || (tick && debt == '0);
  assign urgent = debt >= limit;
  assign pull_ok = debt > -pull_in;

  // A bank counts as quiet once it has stayed closed for 2^QUIET_WIDTH - 1 cycles. A due refresh
  // waits for quiet banks while requests are queued, because a bank that has only just been
  // precharged is usually about to be activated for a row miss.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_cycles <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_open[bank]) begin
          closed_cycles[bank] <= '0;
        end else if (!quiet[bank]) begin
          closed_cycles[bank] <= closed_cycles[bank] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      quiet[bank] = closed_cycles[bank] == '1;
    end
  end

  // per-bank round
  assign pending_banks  = ~round_done;
  assign closed_pending = pending_banks & ~bank_open;
  assign quiet_pending  = pending_banks & quiet;

  always_comb begin
    closed_found = 1'b0;
    closed_pick = '0;
    quiet_found = 1'b0;
    quiet_pick = '0;
    any_pick = '0;
    for (int bank = NUM_BANKS - 1; bank >= 0; bank--) begin
      if (closed_pending[bank]) begin
        closed_found = 1'b1;
        closed_pick  = BANK_WIDTH'(bank);
      end
      if (quiet_pending[bank]) begin
        quiet_found = 1'b1;
        quiet_pick  = BANK_WIDTH'(bank);
      end
      if (pending_banks[bank]) begin
        any_pick = BANK_WIDTH'(bank);
      end
    end
  end

  always_comb begin
    if (quiet_found) begin
      start_target = quiet_pick;
    end else if (closed_found) begin
      start_target = closed_pick;
    end else begin
      start_target = any_pick;
    end
  end

  assign targets_closed = per_bank ? closed_found : (bank_open == '0);
  assign targets_quiet  = per_bank ? quiet_found : (quiet == '1);

  // start condition
  always_comb begin
    want = 1'b0;
    if (state == ST_IDLE && run) begin
      if (flush) begin
        want = due;
      end else begin
        want = urgent || (due && (targets_quiet || sched_idle)) ||
            (pull_enable && pull_ok && sched_idle && targets_closed);
      end
    end
  end

  assign start = want && allow;
  assign busy = state != ST_IDLE;

  // A pull-in gives way to a request, unless its REF issues in this cycle. A PRE that issues in
  // this cycle is kept, and only the refresh behind it is dropped.
  assign withdraw = busy && run && !due && !sched_idle && !refreshed;
  assign target_open = per_bank_q ? bank_open[target] : (bank_open != '0);

  // The close waits tCCD plus two cycles after the banks are blocked. A line whose first column
  // command has already issued then has its second one out before a PRE can take the bank. A
  // sequence is dropped when refresh stops, because no refresh may issue from the second cycle
  // after REF_EN is cleared.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      per_bank_q <= 1'b0;
      target <= '0;
      settle <= '0;
      block <= '0;
    end else if (state != ST_IDLE && (!run || withdraw)) begin
      state <= ST_IDLE;
      block <= '0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_SETTLE;
            per_bank_q <= per_bank;
            target <= start_target;
            settle <= SETTLE_WIDTH'(tccd >> 1) + SETTLE_WIDTH'(2);
            block <= per_bank ? NUM_BANKS'(1) << start_target : '1;
          end
        end
        ST_SETTLE: begin
          if (settle != '0) begin
            settle <= settle - 1'b1;
          end else if (target_open) begin
            state <= ST_CLOSE;
          end else begin
            state <= ST_REFRESH;
          end
        end
        ST_CLOSE: begin
          if (issued) begin
            state <= ST_REFRESH;
          end
        end
        ST_REFRESH: begin
          if (issued) begin
            state <= ST_IDLE;
            block <= '0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_done <= '0;
    end else if (clear) begin
      round_done <= '0;
    end else if (refreshed && per_bank_q) begin
      if ((round_done | (NUM_BANKS'(1) << target)) == '1) begin
        round_done <= '0;
      end else begin
        round_done <= round_done | (NUM_BANKS'(1) << target);
      end
    end
  end

  // request to the maintenance arbiter
  always_comb begin
    req_valid = 1'b0;
    req_cmd   = ROW_NOP;
    req_bank  = '0;
    if (!run) begin
      req_valid = 1'b0;
    end else if (state == ST_CLOSE) begin
      req_valid = 1'b1;
      req_cmd   = per_bank_q ? ROW_PRE : ROW_PREA;
      req_bank  = per_bank_q ? MAX_BANK_WIDTH'(target) : '0;
    end else if (state == ST_REFRESH) begin
      req_valid = 1'b1;
      req_cmd   = per_bank_q ? ROW_REFSB : ROW_REF;
      req_bank  = per_bank_q ? MAX_BANK_WIDTH'(target) : '0;
    end
  end

  // The refresh that follows a PRE is shown in the cycle the PRE issues, so the arbiter can load it
  // at once instead of leaving a gap that the other pseudo-channel could fill.
  always_comb begin
    next_valid = req_valid && !issued && !withdraw;
    next_cmd   = req_cmd;
    next_bank  = req_bank;
    if (state == ST_CLOSE && issued && !withdraw) begin
      next_valid = 1'b1;
      next_cmd   = per_bank_q ? ROW_REFSB : ROW_REF;
    end
  end

  // assertion helpers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_waiting <= 1'b0;
      request_prev <= '0;
    end else begin
      request_waiting <= req_valid && !issued && !withdraw;
      request_prev <= {req_cmd, req_bank};
    end
  end

  assign raise = tick && !refreshed && !clear;
  assign lower = refreshed && !tick && !clear;

`ifndef SYNTHESIS
  debt_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) raise |-> debt < limit);

  debt_within_pull_in :
  assert property (@(posedge clk) disable iff (!rst_n) lower |-> debt > -pull_in);

  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_waiting |-> req_valid && {req_cmd, req_bank} == request_prev);

  block_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> block != '0);

  pull_in_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start && !due |-> sched_idle);

  due_under_load_on_quiet_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && !urgent && !flush && !sched_idle |-> targets_quiet);

  withdrawn_pull_in_releases :
  assert property (@(posedge clk) disable iff (!rst_n) withdraw |=> !busy && block == '0);
`endif

endmodule
