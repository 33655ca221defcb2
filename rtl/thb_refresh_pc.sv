module thb_refresh_pc
  import thb_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 16,
    parameter int unsigned INTERVAL_WIDTH = REFI_WIDTH + 2,
    parameter int unsigned READY_WIDTH = TIMING_WIDTH + 2
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 run,
    input  logic                                 clear,
    input  logic                                 restart,
    input  logic                                 allow,
    input  logic                                 flush,
    input  logic                                 pull_enable,
    input  logic         [   INTERVAL_WIDTH-1:0] interval,
    input  logic                                 per_bank,
    input  logic signed  [       DEBT_WIDTH-1:0] limit,
    input  logic signed  [       DEBT_WIDTH-1:0] pull_in,
    input  logic         [     TIMING_WIDTH-1:0] tccd,
    input  logic         [LONG_TIMING_WIDTH-1:0] trfcsb,
    input  logic         [     TIMING_WIDTH+1:0] wake_lead,
    input  logic                                 xs_window,
    input  logic                                 pd_window,
    input  logic         [      READY_WIDTH-1:0] ready_after_close,
    input  logic         [      READY_WIDTH-1:0] ready_after_settle,
    input  logic         [        NUM_BANKS-1:0] bank_open,
    input  logic         [        NUM_BANKS-1:0] bank_queued,
    input  logic                                 sched_idle,
    output logic                                 next_valid,
    output thb_row_cmd_e                         next_cmd,
    output logic         [   MAX_BANK_WIDTH-1:0] next_bank,
    input  logic                                 issued,
    output logic         [        NUM_BANKS-1:0] block,
    output logic                                 busy,
    output logic                                 withdraw,
    output logic                                 want,
    output logic                                 due,
    output logic                                 wake,
    output logic                                 urgent,
    output logic                                 act_hold,
    output logic signed  [       DEBT_WIDTH-1:0] debt
);

  localparam int unsigned BANK_WIDTH = $clog2(NUM_BANKS);
  localparam int unsigned SETTLE_WIDTH = TIMING_WIDTH;
  localparam int unsigned REQUEST_WIDTH = $bits(thb_row_cmd_e) + MAX_BANK_WIDTH;
  localparam int unsigned RECENCY_WIDTH = 4;
  localparam int unsigned RECENCY_STEP_WIDTH = 3;
  localparam int unsigned LEVELS = BANK_WIDTH;
  localparam int unsigned RECENT_WIDTH = LONG_TIMING_WIDTH - 1;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SETTLE,
    ST_CLOSE,
    ST_REFRESH
  } state_e;

  typedef logic [RECENCY_WIDTH-1:0] age_t;
  typedef logic [BANK_WIDTH-1:0] bank_t;

  state_e                                                  state;
  logic         [    INTERVAL_WIDTH-1:0]                   count;
  logic                                                    tick;
  logic         [    INTERVAL_WIDTH-1:0]                   count_next;
  logic                                                    refreshed;
  logic         [    INTERVAL_WIDTH-1:0]                   wake_threshold;
  logic                                                    interval_short;
  logic                                                    per_bank_q;
  bank_t                                                   target;
  logic         [         NUM_BANKS-1:0]                   round_done;
  logic         [         NUM_BANKS-1:0]                   last_refreshed;
  logic         [         NUM_BANKS-1:0]                   recent;
  logic         [         NUM_BANKS-1:0][RECENT_WIDTH-1:0] recent_wait;
  logic                                                    pending_found;
  logic                                                    target_found;
  logic         [         NUM_BANKS-1:0]                   pending_banks;
  logic         [         NUM_BANKS-1:0]                   closed_pending;
  logic         [         NUM_BANKS-1:0]                   free_banks;
  logic         [         NUM_BANKS-1:0]                   free_closed;
  logic         [         NUM_BANKS-1:0]                   choice_banks;
  bank_t                                                   closed_pick;
  bank_t                                                   any_pick;
  bank_t                                                   recent_pick;
  logic                                                    closed_found;
  logic                                                    free_found;
  logic                                                    free_closed_found;
  logic         [RECENCY_STEP_WIDTH-1:0]                   age_step;
  age_t         [         NUM_BANKS-1:0]                   age;
  logic                                                    targets_idle;
  bank_t                                                   start_target;
  logic                                                    targets_closed;
  logic                                                    pull_ok;
  logic                                                    start;
  logic         [      SETTLE_WIDTH-1:0]                   settle;
  logic         [       READY_WIDTH-1:0]                   ready_wait;
  logic                                                    hold_next;
  logic                                                    target_open;
  logic                                                    req_valid;
  thb_row_cmd_e                                            req_cmd;
  logic         [    MAX_BANK_WIDTH-1:0]                   req_bank;
  logic                                                    request_waiting;
  logic         [     REQUEST_WIDTH-1:0]                   request_prev;
  logic                                                    raise;
  logic         [         NUM_BANKS-1:0]                   recent_counting;
  logic                                                    lower;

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

  // The wake lets a PDX and its tXP pass before a debt of zero rises. The threshold follows the
  // interval one cycle late, which the wake lead allows for. An interval shorter than the lead
  // can take a pulled-in debt from -1 to 1 within it, so such a unit stays awake at any debt.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_threshold <= '1;
      interval_short <= 1'b0;
    end else if (interval > INTERVAL_WIDTH'(wake_lead)) begin
      wake_threshold <= interval - INTERVAL_WIDTH'(wake_lead);
      interval_short <= 1'b0;
    end else begin
      wake_threshold <= '0;
      interval_short <= interval != INTERVAL_WIDTH'(wake_lead);
    end
  end

  assign wake = due || (run && (interval_short || (debt == '0 && count >= wake_threshold)));
  assign urgent = debt >= limit;
  assign pull_ok = debt > -pull_in;

  // Each bank's age counts the time since it last had a queued line, in steps of 8 cycles, and
  // saturates at 15 steps.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_step <= '0;
      age <= '1;
    end else begin
      age_step <= age_step + 1'b1;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_queued[bank]) begin
          age[bank] <= '0;
        end else if (age_step == '1 && age[bank] != '1) begin
          age[bank] <= age[bank] + 1'b1;
        end
      end
    end
  end

  // Cycles left until a REFSB to the bank is legal again in either slot. The flag is kept in its
  // own flop so that the round pick reads one register per bank.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_wait <= '0;
      recent <= '0;
    end else if (restart) begin
      recent_wait <= '0;
      recent <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (refreshed && per_bank_q && target == bank_t'(bank)) begin
          recent_wait[bank] <= RECENT_WIDTH'(trfcsb >> 1);
          recent[bank] <= 1'b1;
        end else if (recent_wait[bank] != '0) begin
          recent_wait[bank] <= recent_wait[bank] - 1'b1;
          recent[bank] <= recent_wait[bank] > RECENT_WIDTH'(1);
        end
      end
    end
  end

  // per-bank round
  // Neither the bank refreshed last nor a bank still inside its tRFCSB is picked, so no REFSB waits
  // for tRFCSB, which the urgency bound does not cover. With no such bank owed the REFSB waits.
  assign pending_banks  = ~round_done & ~last_refreshed & ~recent;
  assign pending_found  = pending_banks != '0;
  assign target_found   = !per_bank || pending_found;
  assign closed_pending = pending_banks & ~bank_open;
  assign free_banks     = pending_banks & ~bank_queued;
  assign free_closed    = free_banks & ~bank_open;

  always_comb begin
    closed_found = 1'b0;
    closed_pick = '0;
    any_pick = '0;
    for (int bank = NUM_BANKS - 1; bank >= 0; bank--) begin
      if (closed_pending[bank]) begin
        closed_found = 1'b1;
        closed_pick  = bank_t'(bank);
      end
      if (pending_banks[bank]) begin
        any_pick = bank_t'(bank);
      end
    end
  end

  assign free_found = free_banks != '0;
  assign free_closed_found = free_closed != '0;
  assign choice_banks = free_closed_found ? free_closed : free_banks;

  // The most recently used free bank is the one a stream of sequential lines comes back to last,
  // so the tree keeps the smaller age, and the lower bank on a tie.
  always_comb begin
    logic  [NUM_BANKS-1:0] valid;
    age_t                  best_age [NUM_BANKS];
    bank_t                 best_bank[NUM_BANKS];
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      valid[bank] = choice_banks[bank];
      best_age[bank] = age[bank];
      best_bank[bank] = bank_t'(bank);
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int node = 0; node < (NUM_BANKS >> (level + 1)); node++) begin
        logic take_right;
        take_right  = valid[2*node+1] && (!valid[2*node] || best_age[2*node+1] < best_age[2*node]);
        valid[node] = valid[2*node] || valid[2*node+1];
        if (take_right) begin
          best_age[node]  = best_age[2*node+1];
          best_bank[node] = best_bank[2*node+1];
        end else begin
          best_age[node]  = best_age[2*node];
          best_bank[node] = best_bank[2*node];
        end
      end
    end
    recent_pick = best_bank[0];
  end

  // An urgent refresh with every owed bank queued falls back to a closed bank, then any.
  always_comb begin
    if (free_found) begin
      start_target = recent_pick;
    end else if (closed_found) begin
      start_target = closed_pick;
    end else begin
      start_target = any_pick;
    end
  end

  assign targets_closed = per_bank ? free_closed_found : (bank_open == '0);
  assign targets_idle   = per_bank ? free_found : (bank_queued == '0);

  // start condition
  always_comb begin
    want = 1'b0;
    if (state == ST_IDLE && run && target_found) begin
      if (flush) begin
        want = due;
      end else begin
        want = urgent || (due && (targets_idle || sched_idle)) ||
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

  // ACT hold at urgency
  // ACTs to other banks spaced closer than tRREFD would keep an urgent REFSB out for good, so
  // they are held back from the cycle in which the target bank's own rules allow the REFSB until
  // it issues. After the unit's PRE that is tRP. A target found closed at the end of the settle
  // wait may have been closed by an RDA or WRA whose precharge is still to come, so the wait
  // then also allows the close time.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_wait <= '0;
    end else if (state == ST_SETTLE && settle == '0 && !target_open) begin
      ready_wait <= ready_after_settle;
    end else if (state == ST_CLOSE && issued) begin
      ready_wait <= ready_after_close;
    end else if (ready_wait != '0) begin
      ready_wait <= ready_wait - 1'b1;
    end
  end

  assign hold_next = run && per_bank_q && urgent && state == ST_REFRESH && ready_wait == '0 &&
      !issued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_hold <= 1'b0;
    end else begin
      act_hold <= hold_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_refreshed <= '0;
    end else if (restart) begin
      last_refreshed <= '0;
    end else if (refreshed && per_bank_q) begin
      last_refreshed <= NUM_BANKS'(1) << target;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_done <= '0;
    end else if (restart) begin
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
    if (run && state == ST_CLOSE && issued && !withdraw) begin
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

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_recent
    assign recent_counting[bank] = recent_wait[bank] != '0;
  end

  assign raise = tick && !refreshed && !clear;
  assign lower = refreshed && !tick && !clear;

`ifndef SYNTHESIS
  // REFSB history, checked as in the formal harness: ticks since each bank's REFSB and the
  // shortest interval seen since init
  localparam int unsigned TICK_COUNT_WIDTH = BANK_WIDTH + 1;
  localparam int unsigned SPAN_WIDTH = INTERVAL_WIDTH + TICK_COUNT_WIDTH + 1;

  logic [NUM_BANKS-1:0][TICK_COUNT_WIDTH-1:0] ticks_since;
  logic [INTERVAL_WIDTH-1:0] interval_low;
  logic [NUM_BANKS-1:0] history_wrong;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ticks_since  <= '1;
      interval_low <= '1;
    end else begin
      if (restart) begin
        interval_low <= '1;
      end else if (interval < interval_low) begin
        interval_low <= interval;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (refreshed && per_bank_q && target == bank_t'(bank)) begin
          ticks_since[bank] <= TICK_COUNT_WIDTH'(tick);
        end else if (tick && ticks_since[bank] != '1) begin
          ticks_since[bank] <= ticks_since[bank] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic signed [DEBT_WIDTH+1:0] room;
      logic [$clog2(NUM_BANKS+1)-1:0] later;
      logic [SPAN_WIDTH-1:0] age_slots;
      logic [SPAN_WIDTH-1:0] spacing;
      later = '0;
      for (int other = 0; other < NUM_BANKS; other++) begin
        if (recent[other] && recent_wait[other] >= recent_wait[bank]) begin
          later = later + 1'b1;
        end
      end
      room = (DEBT_WIDTH + 2)'(limit) - (DEBT_WIDTH + 2)'(later) +
          (DEBT_WIDTH + 2)'(ticks_since[bank]);
      age_slots = (SPAN_WIDTH'(trfcsb >> 1) + SPAN_WIDTH'(1) - SPAN_WIDTH'(recent_wait[bank])) << 1;
      spacing = SPAN_WIDTH'(count);
      if (ticks_since[bank] > 1) begin
        spacing = spacing + SPAN_WIDTH'(ticks_since[bank] - 1'b1) * SPAN_WIDTH'(interval_low);
      end
      history_wrong[bank] = 1'b0;
      if (recent[bank] && per_bank) begin
        if ((DEBT_WIDTH + 2)'(debt) > room) begin
          history_wrong[bank] = 1'b1;
        end
        if (ticks_since[bank] != '0 && age_slots < spacing) begin
          history_wrong[bank] = 1'b1;
        end
        if (!round_done[bank] && !last_refreshed[bank]) begin
          for (int other = 0; other < NUM_BANKS; other++) begin
            if ((round_done[other] || last_refreshed[other]) &&
                !(recent[other] && recent_wait[other] > recent_wait[bank])) begin
              history_wrong[bank] = 1'b1;
            end
          end
        end
      end
    end
  end

  refsb_history :
  assert property (@(posedge clk) disable iff (!rst_n) run |-> history_wrong == '0);

  // A shorter interval, or refresh enabled again, can bring a tick closer than the wake lead.
  logic [INTERVAL_WIDTH-1:0] interval_prev;
  logic                      interval_moved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_prev  <= '1;
      interval_moved <= 1'b0;
    end else begin
      interval_prev  <= interval;
      interval_moved <= (pd_window && interval_moved) || interval != interval_prev || !run;
    end
  end

  debt_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) raise |-> debt < limit);

  debt_within_pull_in :
  assert property (@(posedge clk) disable iff (!rst_n) lower |-> debt > -pull_in);

  debt_clear_through_xs :
  assert property (@(posedge clk) disable iff (!rst_n)
      xs_window |-> !run && debt == '0 && count == '0);

  no_debt_due_in_power_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      pd_window && raise && debt == '0 |-> interval_moved || interval != interval_prev);

  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_waiting && run |-> req_valid && {req_cmd, req_bank} == request_prev);

  block_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> block != '0);

  pull_in_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start && !due |-> sched_idle);

  due_under_load_on_idle_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && !urgent && !flush && !sched_idle |-> targets_idle);

  per_bank_start_on_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && per_bank && free_found |-> !bank_queued[start_target] && !round_done[start_target]);

  refresh_once_per_round :
  assert property (@(posedge clk) disable iff (!rst_n)
      refreshed && per_bank_q |-> !round_done[target] && !last_refreshed[target]);

  last_in_round :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_done != '0 |-> (last_refreshed & ~round_done) == '0);

  per_bank_start_after_rfcsb :
  assert property (@(posedge clk) disable iff (!rst_n) start && per_bank |-> !recent[start_target]);

  target_outside_rfcsb :
  assert property (@(posedge clk) disable iff (!rst_n) busy && per_bank_q |-> !recent[target]);

  recent_flag :
  assert property (@(posedge clk) disable iff (!rst_n) recent == recent_counting);

  pull_in_closes_no_bank :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_CLOSE && issued |-> debt > 0);

  withdrawn_pull_in_releases :
  assert property (@(posedge clk) disable iff (!rst_n) withdraw |=> !busy && block == '0);

  act_hold_only_for_refsb :
  assert property (@(posedge clk) disable iff (!rst_n)
      act_hold |-> state == ST_REFRESH && per_bank_q);

  act_hold_released :
  assert property (@(posedge clk) disable iff (!rst_n) refreshed |=> !act_hold);

  target_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && per_bank_q |-> !round_done[target] && !last_refreshed[target]);

  round_never_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      (round_done | last_refreshed) != '1 && $onehot0(
      last_refreshed
  ));
`endif

endmodule
