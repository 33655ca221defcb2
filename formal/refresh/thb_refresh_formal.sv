module thb_refresh_formal
  import thb_pkg::*;
(
    input logic                            clk,
    input thb_rcfg_t                       rcfg,
    input logic                            init_request,
    input logic      [TEMP_WIDTH-1:0]      temp,
    input logic                            cattrip,
    input logic      [    NUM_PC-1:0][3:0] bank_open,
    input logic      [    NUM_PC-1:0][3:0] bank_queued,
    input logic                            fe_idle,
    input logic      [    NUM_PC-1:0]      sched_idle,
    input logic                            dp_idle,
    input logic                            grant_early,
    input logic      [    NUM_PC-1:0]      act_request,
    input logic      [REFI_WIDTH+1:0]      interval_floor
);

  localparam int unsigned NB = 4;
  localparam int unsigned BANK_SHIFT = $clog2(NB);
  localparam int unsigned WAIT_WIDTH = 8;
  localparam int unsigned READY_WIDTH = TIMING_WIDTH + 2;
  localparam int unsigned AGE_WIDTH = LONG_TIMING_WIDTH + 1;
  localparam int unsigned TICKS_WIDTH = 2;

  // reset for one cycle
  // The unit takes the reset asynchronously and the harness synchronously.
  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  initial rst_n = 1'b0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // init done rises once and stays
  logic init_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else if (init_request) begin
      init_done <= 1'b1;
    end
  end

  // locked registers hold their value, live ones are free in every cycle
  // REF_EN is held too, because the debt limit is promised only while refresh stays enabled.
  typedef struct packed {
    logic                           enable;
    thb_timing_t                    timing;
    logic                           per_bank;
    logic [3:0]                     postpone;
    logic [3:0]                     pull_in;
    logic [REFI_WIDTH+1:0]          floor;
    thb_rate_e [NUM_TEMP_CODES-1:0] temp_rate;
  } locked_t;

  locked_t locked;
  locked_t locked_prev;
  logic    locked_held;

  // TEMP_RATE stays live at the reference size, where every code gives at least the floor
  thb_rate_e [NUM_TEMP_CODES-1:0] held_rates;

`ifdef REFERENCE_SIZE
  assign held_rates = '0;
`else
  assign held_rates = rcfg.refresh.temp_rate;
`endif

  assign locked = '{
          enable: rcfg.refresh.enable,
          timing: rcfg.timing,
          per_bank: rcfg.refresh.per_bank,
          postpone: rcfg.refresh.postpone,
          pull_in: rcfg.refresh.pull_in,
          floor: interval_floor,
          temp_rate: held_rates
      };

  initial locked_held = 1'b0;

  always @(posedge clk) begin
    locked_prev <= locked;
    locked_held <= 1'b1;
  end

  // register rules
  // The timings are free at formal size and tRFCSB up to its limit. Software keeps every interval
  // that the TEMP table can select at or above a floor that meets both interval rules, so the
  // floor stands for the shortest interval while the table changes under it.
  localparam int unsigned BOUND_WIDTH = 8;
  localparam int unsigned INTERVAL_WIDTH = REFI_WIDTH + 2;

  typedef logic [BOUND_WIDTH-1:0] bound_t;
  typedef logic [INTERVAL_WIDTH-1:0] interval_t;
  typedef logic [AGE_WIDTH-1:0] age_t;

  localparam int unsigned SPAN_WIDTH = INTERVAL_WIDTH + 4;

  typedef logic [SPAN_WIDTH-1:0] span_t;

  function automatic interval_t refresh_interval(
      input thb_rate_e rate, input logic [REFI_WIDTH-1:0] trefi, input logic per_bank);
    interval_t interval;
    case (rate)
      RATE_QUARTER: interval = interval_t'(trefi) << 2;
      RATE_HALF: interval = interval_t'(trefi) << 1;
      RATE_DOUBLE: interval = interval_t'(trefi) >> 1;
      RATE_QUAD: interval = interval_t'(trefi) >> 2;
      default: interval = interval_t'(trefi);
    endcase
    if (per_bank) begin
      interval = interval >> BANK_SHIFT;
    end
    return interval;
  endfunction

  bound_t                         close_wait;
  bound_t                         refresh_wait;
  bound_t                         own_wait_close;
  bound_t                         own_wait_settle;
  bound_t                         spacing_wait;
  bound_t                         urgency_bound;
  interval_t                      entry_span;
  interval_t                      entry_wait;
  logic                           entry_fits;
  logic      [NUM_TEMP_CODES-1:0] floor_above;
  age_t                           rfcsb_wait;

  always_comb begin
    bound_t write_recovery;
    bound_t column_to_precharge;
    write_recovery = bound_t'(rcfg.timing.wl) + bound_t'(2) + bound_t'(rcfg.timing.twr);
    column_to_precharge = (bound_t'(rcfg.timing.trtp) > write_recovery) ? bound_t'(rcfg.timing.trtp)
                                                                       : write_recovery;
    close_wait = bound_t'(rcfg.timing.tccd) + column_to_precharge;
    if (bound_t'(rcfg.timing.tras) > close_wait) begin
      close_wait = bound_t'(rcfg.timing.tras);
    end
    refresh_wait = bound_t'(rcfg.timing.trp)
                 + (rcfg.refresh.per_bank ? bound_t'(rcfg.timing.trrefd) : bound_t'(rcfg.timing.trfc));
    urgency_bound = close_wait + refresh_wait + bound_t'(rcfg.timing.tccd) + bound_t'(17);

    // cycles until the rules of its own bank allow a REFSB, after the unit's PRE or after a
    // target found closed, and cycles from an ACT to a REFSB in either slot
    own_wait_close = (bound_t'(rcfg.timing.trp) + bound_t'(1)) >> 1;
    rfcsb_wait = (age_t'(rcfg.timing.trfcsb) + age_t'(2)) >> 1;
    own_wait_settle = (close_wait + bound_t'(rcfg.timing.trp) + bound_t'(1)) >> 1;
    spacing_wait = (bound_t'(rcfg.timing.trrefd) + bound_t'(2)) >> 1;

    // slots that a debt can run on while the SRE waits after the last refresh of the entry
    entry_span = interval_t'(rcfg.refresh.per_bank ? rcfg.timing.trfcsb : rcfg.timing.trfc);
    if (interval_t'(rcfg.timing.trp) > entry_span) begin
      entry_span = interval_t'(rcfg.timing.trp);
    end
    entry_wait = (entry_span > interval_t'(5)) ? entry_span - interval_t'(1) : interval_t'(4);
    entry_fits = entry_wait + interval_t'(urgency_bound) <=
        interval_t'(rcfg.refresh.postpone) * interval_floor;

    floor_above = '1;
    for (int code = 0; code < NUM_TEMP_CODES; code++) begin
      floor_above[code] = interval_floor <=
          refresh_interval(rcfg.refresh.temp_rate[code], rcfg.timing.trefi, rcfg.refresh.per_bank);
    end
  end

  always_comb begin
    if (locked_held) begin
      assume (locked == locked_prev);
    end
    assume (interval_t'(urgency_bound) < interval_floor && floor_above == '1);
    if (rcfg.refresh.per_bank) begin
      assume (interval_t'(rcfg.timing.trfcsb) + interval_t'(2) <= interval_t'(NB - 1) * interval_floor);
    end
    assume (rcfg.timing.trfcsb >= 2);
    assume (entry_fits || (!rcfg.power.sr_enable && !rcfg.power.sr_request));

    // formal size
    assume (rcfg.timing.tras inside {[2 : 3]} && rcfg.timing.tccd inside {[2 : 3]});
    assume (rcfg.timing.trtp inside {[2 : 3]} && rcfg.timing.wl inside {[2 : 3]});
    assume (rcfg.timing.twr inside {[2 : 3]} && rcfg.timing.trp inside {[2 : 3]});
    assume (rcfg.timing.trfc inside {[2 : 3]} && rcfg.timing.trrefd inside {[2 : 3]});
    assume (rcfg.refresh.postpone inside {[1 : 8]} && rcfg.refresh.pull_in <= 15);
    assume (rcfg.power.pd_idle <= 3 && rcfg.power.sr_idle <= 3);
`ifdef REFERENCE_SIZE
    assume (rcfg.timing.tras == 2 && rcfg.timing.tccd == 2 && rcfg.timing.trtp == 2);
    assume (rcfg.timing.wl == 2 && rcfg.timing.twr == 2 && rcfg.timing.trp == 2);
    assume (rcfg.timing.trfc == 2 && rcfg.timing.trrefd == 2 && interval_floor == 18'd32);
    assume (rcfg.timing.trefi == (rcfg.refresh.per_bank ? 16'd128 : 16'd32));
    assume (rcfg.refresh.postpone <= 2 && rcfg.refresh.pull_in <= 1);
    for (int code = 0; code < NUM_TEMP_CODES; code++) begin
      assume (rcfg.refresh.temp_rate[code] inside {RATE_QUARTER, RATE_HALF, RATE_NORMAL});
    end
`endif
`ifdef BUG_SEARCH
    assume (rcfg.refresh.per_bank && rcfg.timing.trefi == 16'd128 && interval_floor == 18'd32);
    assume (rcfg.timing.trfcsb == 10'd94 && rcfg.refresh.postpone == 4'd1);
    assume (rcfg.timing.tras == 2 && rcfg.timing.tccd == 2 && rcfg.timing.trtp == 2);
    assume (rcfg.timing.wl == 2 && rcfg.timing.twr == 2 && rcfg.timing.trp == 2);
    assume (rcfg.timing.trrefd == 2 && rcfg.refresh.temp_rate == {NUM_TEMP_CODES{RATE_NORMAL}});
`endif
  end

  // blocks, interrupts and the power status are not checked here
  // verilator lint_off UNUSEDSIGNAL
  thb_row_cand_t                                                              maint_cand;
  thb_ref_stat_t                                                              stat;
  thb_irq_t                                                                   irq_event;
  logic          [     NUM_PC-1:0][            NB-1:0]                        ref_block;
  // verilator lint_on UNUSEDSIGNAL
  logic          [     NUM_PC-1:0]                                            act_hold;
  logic                                                                       maint_issue;
  logic          [ WAIT_WIDTH-1:0]                                            offer_wait;
  bound_t                                                                     grant_bound;

  // maintenance grants
  // A command is granted at the latest when it has waited its share of the urgency bound, a PRE the
  // close wait and every other command tRP plus the refresh spacing, both rounded up to whole
  // cycles. The wait of a unit command counts from the cycle its unit raised the request, because
  // its legality depends only on earlier commands to its own pseudo-channel, and the wait of a
  // power command counts from its offer. A REFSB is granted only at tRREFD from the last ACT or
  // REFSB of its pseudo-channel and at tRFCSB from the last REFSB to its bank, and at the latest
  // once its own bank allows it and both hold. Its own bank allows it tRP after the unit's PRE, or
  // the close wait and tRP after the start of the request when the target was found closed, since
  // an RDA or WRA may still precharge it. An SRE waits for tRFCSB after every REFSB.
  logic          [     NUM_PC-1:0]                                            unit_valid;
  thb_row_cmd_e  [     NUM_PC-1:0]                                            unit_cmd;
  logic          [     NUM_PC-1:0]                                            unit_valid_prev;
  thb_row_cmd_e  [     NUM_PC-1:0]                                            unit_cmd_prev;
  logic          [     NUM_PC-1:0][    WAIT_WIDTH-1:0]                        unit_age;
  logic          [     NUM_PC-1:0][    WAIT_WIDTH-1:0]                        unit_wait;
  logic                                                                       power_owned;
  logic          [ WAIT_WIDTH-1:0]                                            cand_wait;
  logic          [     NUM_PC-1:0]                                            unit_run;
  logic          [     NUM_PC-1:0]                                            unit_busy;
  logic          [     NUM_PC-1:0][  TIMING_WIDTH-1:0]                        unit_settle;
  logic          [     NUM_PC-1:0][INTERVAL_WIDTH-1:0]                        unit_count;
  logic          [            1:0]                                            owner;
  logic          [     NUM_PC-1:0][            NB-1:0]                        round_done;
  logic          [     NUM_PC-1:0][            NB-1:0]                        last_refreshed;
  logic          [     NUM_PC-1:0][               1:0]                        unit_target;
  logic          [     NUM_PC-1:0]                                            unit_per_bank;
  logic          [     NUM_PC-1:0][MAX_BANK_WIDTH-1:0]                        unit_bank;
  logic          [     NUM_PC-1:0][   READY_WIDTH-1:0]                        unit_ready_wait;
  logic          [READY_WIDTH-1:0]                                            ready_after_close;
  logic          [READY_WIDTH-1:0]                                            ready_after_settle;
  logic          [     NUM_PC-1:0]                                            unit_closed;
  logic          [     NUM_PC-1:0]                                            act_issue;
  logic          [     NUM_PC-1:0][    WAIT_WIDTH-1:0]                        act_age;
  logic          [     NUM_PC-1:0]                                            refsb_spaced;
  logic                                                                       refsb_cand;
  logic                                                                       sre_cand;
  logic                                                                       sre_blocked;
  logic                                                                       sre_due;
  age_t                                                                       maint_age;
  logic          [     NUM_PC-1:0]                                            refsb_issue;
  logic          [     NUM_PC-1:0]                                            unit_tick;
  logic          [     NUM_PC-1:0]                                            unit_clear;
  age_t          [     NUM_PC-1:0][            NB-1:0]                        refsb_age;
  logic          [     NUM_PC-1:0][            NB-1:0]                        bank_recent;
  logic          [     NUM_PC-1:0][            NB-1:0][      TICKS_WIDTH-1:0] refsb_ticks;
  logic          [     NUM_PC-1:0][            NB-1:0][LONG_TIMING_WIDTH-2:0] recent_wait;
  logic          [     NUM_PC-1:0][            NB-1:0]                        unit_recent;

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_wait
    assign unit_wait[pc] = (unit_valid_prev[pc] && unit_cmd_prev[pc] == unit_cmd[pc]) ? unit_age[pc]
                                                                                      : '0;

    always_ff @(posedge clk) begin
      unit_valid_prev[pc] <= rst_n && unit_valid[pc];
      unit_cmd_prev[pc]   <= unit_cmd[pc];
      if (unit_wait[pc] != '1) begin
        unit_age[pc] <= unit_wait[pc] + 1'b1;
      end else begin
        unit_age[pc] <= unit_wait[pc];
      end
    end
  end

  // scheduler ACTs, free except while held
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_act
    assign act_issue[pc] = act_request[pc] && !act_hold[pc];
    assign refsb_spaced[pc] = !act_issue[pc] && bound_t'(act_age[pc]) >= spacing_wait;

    assign refsb_issue[pc] = maint_issue && maint_cand.cmd == ROW_REFSB && maint_cand.pc == 1'(pc);

    always_ff @(posedge clk) begin
      if (act_issue[pc] || refsb_issue[pc]) begin
        act_age[pc] <= WAIT_WIDTH'(1);
      end else if (act_age[pc] != '1) begin
        act_age[pc] <= act_age[pc] + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !unit_busy[pc]) begin
        unit_closed[pc] <= 1'b0;
      end else if (maint_issue && owner == 2'(pc + 1) && maint_cand.cmd inside {ROW_PRE, ROW_PREA}) begin
        unit_closed[pc] <= 1'b1;
      end
    end
  end

  // REFSB history of each bank: cycles since its last REFSB and debt ticks of its pseudo-channel
  // from that cycle on
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_history
    for (genvar bank = 0; bank < NB; bank++) begin : g_bank
      assign bank_recent[pc][bank] = refsb_age[pc][bank] < rfcsb_wait;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          refsb_age[pc][bank]   <= '1;
          refsb_ticks[pc][bank] <= '1;
        end else if (refsb_issue[pc] && maint_cand.bank == MAX_BANK_WIDTH'(bank)) begin
          refsb_age[pc][bank]   <= age_t'(1);
          refsb_ticks[pc][bank] <= TICKS_WIDTH'(unit_tick[pc]);
        end else begin
          if (refsb_age[pc][bank] != '1) begin
            refsb_age[pc][bank] <= refsb_age[pc][bank] + 1'b1;
          end
          if (unit_tick[pc] && refsb_ticks[pc][bank] != '1) begin
            refsb_ticks[pc][bank] <= refsb_ticks[pc][bank] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (maint_cand.cmd inside {ROW_PRE, ROW_PREA}) begin
      grant_bound = (close_wait + bound_t'(1)) >> 1;
    end else if (maint_cand.cmd == ROW_REFSB) begin
      grant_bound = unit_closed[maint_cand.pc] ? own_wait_close : own_wait_settle;
    end else begin
      grant_bound = (refresh_wait + bound_t'(1)) >> 1;
    end
  end

  assign cand_wait = power_owned ? offer_wait : unit_wait[maint_cand.pc];
  assign refsb_cand = maint_cand.valid && maint_cand.cmd == ROW_REFSB;
  assign sre_cand = maint_cand.valid && power_owned && maint_cand.cmd == ROW_SRE;
  assign maint_issue = maint_cand.valid &&
      (!refsb_cand || (refsb_spaced[maint_cand.pc] &&
                       !bank_recent[maint_cand.pc][maint_cand.bank[1:0]])) &&
      (!sre_cand || !sre_blocked) &&
      (grant_early || (bound_t'(cand_wait) >= grant_bound) || sre_due);

  // An SRE is allowed tRFCSB after every REFSB and is granted at the latest once its slot 1 is
  // tRP after the last PRE or PREA, tRFC after the last REF and tRFCSB after the last REFSB.
  always_comb begin
    sre_blocked = 1'b0;
    for (int p = 0; p < NUM_PC; p++) begin
      for (int b = 0; b < NB; b++) begin
        if (refsb_age[p][b] < (age_t'(rcfg.timing.trfcsb) + age_t'(1)) >> 1) begin
          sre_blocked = 1'b1;
        end
      end
    end
    sre_due = sre_cand && maint_age >= age_t'((entry_span + interval_t'(1)) >> 1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      maint_age <= '1;
    end else if (maint_issue && maint_cand.cmd inside {ROW_PRE, ROW_PREA, ROW_REF, ROW_REFSB}) begin
      maint_age <= age_t'(1);
    end else if (maint_age != '1) begin
      maint_age <= maint_age + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !maint_cand.valid || maint_issue) begin
      offer_wait <= '0;
    end else if (offer_wait != '1) begin
      offer_wait <= offer_wait + 1'b1;
    end
  end

  logic power_valid;
  thb_row_cmd_e power_cmd;
  logic power_pc;
  logic power_sleep;
  logic power_flush;
  logic power_to_self_ref;
  interval_t unit_interval;

  thb_refresh_formal_unit u_unit (
      .clk               (clk),
      .rst_n             (rst_n),
      .rcfg              (rcfg),
      .init_done         (init_done),
      .temp              (temp),
      .cattrip           (cattrip),
      .bank_open         (bank_open),
      .bank_queued       (bank_queued),
      .fe_idle           (fe_idle),
      .sched_idle        (sched_idle),
      .dp_idle           (dp_idle),
      .ref_block         (ref_block),
      .act_hold          (act_hold),
      .maint_cand        (maint_cand),
      .maint_issue       (maint_issue),
      .stat              (stat),
      .irq_event         (irq_event),
      .unit_valid        (unit_valid),
      .unit_cmd          (unit_cmd),
      .power_owned       (power_owned),
      .unit_run          (unit_run),
      .unit_busy         (unit_busy),
      .unit_settle       (unit_settle),
      .unit_count        (unit_count),
      .unit_round_done   (round_done),
      .unit_last         (last_refreshed),
      .unit_target       (unit_target),
      .unit_per_bank     (unit_per_bank),
      .unit_bank         (unit_bank),
      .unit_ready_wait   (unit_ready_wait),
      .ready_after_close (ready_after_close),
      .ready_after_settle(ready_after_settle),
      .owner             (owner),
      .unit_tick         (unit_tick),
      .unit_clear        (unit_clear),
      .unit_recent       (unit_recent),
      .unit_recent_wait  (recent_wait),
      .unit_interval     (unit_interval),
      .power_valid       (power_valid),
      .power_cmd         (power_cmd),
      .power_pc          (power_pc),
      .power_sleep       (power_sleep),
      .power_flush       (power_flush),
      .power_to_self_ref (power_to_self_ref)
  );

  // debt limits
  logic [NUM_PC-1:0] over_limit;
  logic [NUM_PC-1:0] under_pull_in;
  logic [NUM_PC-1:0] at_limit;

  always_comb begin
    for (int p = 0; p < NUM_PC; p++) begin
      logic signed [DEBT_WIDTH:0] debt;
      logic signed [DEBT_WIDTH:0] postpone;
      logic signed [DEBT_WIDTH:0] pull_in;
      debt = {stat.debt[p][DEBT_WIDTH-1], stat.debt[p]};
      postpone = {2'b00, rcfg.refresh.postpone};
      pull_in = {2'b00, rcfg.refresh.pull_in};
      over_limit[p] = debt > postpone;
      under_pull_in[p] = debt < -pull_in;
      at_limit[p] = debt == postpone;
    end
  end

  // Invariants of the unit that make the limits inductive. An urgent unit refreshes within the
  // urgency bound U of the tick that made it urgent, and its interval counter has counted the
  // slots since that tick. A unit refreshes early only while the debt is above -PULL_IN. The
  // candidate belongs to the unit that owns it, and a close waits at most tCCD / 2 + 2 cycles.
  logic      [NUM_PC-1:0] urgent_late;
  interval_t [NUM_PC-1:0] held_slots;
  logic      [NUM_PC-1:0] pull_in_late;
  logic      [NUM_PC-1:0] settle_long;
  logic      [NUM_PC-1:0] owner_stray;
  logic      [NUM_PC-1:0] target_done;
  logic      [NUM_PC-1:0] ready_long;
  logic                   ready_after_long;
  logic                   power_stray;

  always_comb begin
    for (int p = 0; p < NUM_PC; p++) begin
      logic signed [DEBT_WIDTH:0] debt;
      debt = {stat.debt[p][DEBT_WIDTH-1], stat.debt[p]};
      urgent_late[p] = at_limit[p] &&
          span_t'(unit_count[p]) > span_t'(urgency_bound) + span_t'(held_slots[p]);
      pull_in_late[p] = unit_busy[p] && debt <= -$signed({2'b00, rcfg.refresh.pull_in});
      settle_long[p] = unit_settle[p] > (rcfg.timing.tccd >> 1) + TIMING_WIDTH'(2);
      owner_stray[p] = maint_cand.valid && owner == 2'(p + 1) && unit_run[p]
                     && !(unit_valid[p] && maint_cand.cmd == unit_cmd[p] && maint_cand.pc == 1'(p)
                     && maint_cand.bank == unit_bank[p]);
      target_done[p] = (unit_busy[p] && unit_per_bank[p] &&
          (round_done[p][unit_target[p]] || last_refreshed[p][unit_target[p]]))
          || (round_done[p] | last_refreshed[p]) == '1 || $countones(last_refreshed[p]) > 1 ||
          (round_done[p] != '0 && (last_refreshed[p] & ~round_done[p]) != '0) ||
          (unit_busy[p] && unit_per_bank[p] != rcfg.refresh.per_bank);
      ready_long[p] = READY_WIDTH'(unit_ready_wait[p]) >= READY_WIDTH'(own_wait_settle);
    end
    ready_after_long = READY_WIDTH'(ready_after_close) >= READY_WIDTH'(own_wait_close) ||
        READY_WIDTH'(ready_after_settle) >= READY_WIDTH'(own_wait_settle);
    power_stray = (maint_cand.valid && power_owned &&
        (!(maint_cand.cmd inside {ROW_PREA, ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX}) ||
         power_cmd != maint_cand.cmd || power_pc != maint_cand.pc)) ||
        (power_sleep && unit_busy != '0);
  end

  // REFSB history, which keeps an owed bank outside its tRFCSB at urgency. For a bank inside its
  // tRFCSB, the debt has fallen by one for every REFSB from its own on and risen by one for every
  // tick since, and those ticks are spaced by at least the interval floor. Every bank done in the
  // round, and the bank refreshed last, was refreshed after any owed bank. The unit's own tRFCSB
  // wait follows the history, and no bank is inside its tRFCSB when the debts restart.
  logic [NUM_PC-1:0] history_debt;
  logic [NUM_PC-1:0] history_spacing;
  logic [NUM_PC-1:0] history_order;
  logic [NUM_PC-1:0] history_counter;
  logic [NUM_PC-1:0] history_target;
  logic [NUM_PC-1:0] history_clear;
  logic              floor_wrong;

  always_comb begin
    for (int p = 0; p < NUM_PC; p++) begin
      history_debt[p] = 1'b0;
      history_spacing[p] = 1'b0;
      history_order[p] = 1'b0;
      history_counter[p] = 1'b0;
      history_clear[p] = (unit_clear[p] || !rcfg.refresh.per_bank) && bank_recent[p] != '0;
      history_target[p] = unit_busy[p] && unit_per_bank[p] && bank_recent[p][unit_target[p]];
      for (int b = 0; b < NB; b++) begin
        logic signed [DEBT_WIDTH+1:0] debt;
        logic signed [DEBT_WIDTH+1:0] room;
        logic        [           2:0] later;
        span_t                        spacing;
        debt  = {{2{stat.debt[p][DEBT_WIDTH-1]}}, stat.debt[p]};
        later = '0;
        for (int x = 0; x < NB; x++) begin
          if (refsb_age[p][x] <= refsb_age[p][b]) begin
            later = later + 1'b1;
          end
        end
        room = $signed({3'b000, rcfg.refresh.postpone}) - $signed({4'b0000, later}) +
            $signed({5'b00000, refsb_ticks[p][b]});
        spacing = span_t'(unit_count[p]);
        if (refsb_ticks[p][b] >= TICKS_WIDTH'(2)) begin
          spacing = spacing + span_t'(interval_floor);
        end
        if (refsb_ticks[p][b] == '1) begin
          spacing = spacing + span_t'(interval_floor);
        end
        if (bank_recent[p][b]) begin
          if (debt > room) begin
            history_debt[p] = 1'b1;
          end
          if (refsb_ticks[p][b] != '0 && span_t'(refsb_age[p][b]) << 1 < spacing) begin
            history_spacing[p] = 1'b1;
          end
          if (!round_done[p][b] && !last_refreshed[p][b]) begin
            for (int x = 0; x < NB; x++) begin
              if ((round_done[p][x] || last_refreshed[p][x]) &&
                  refsb_age[p][x] >= refsb_age[p][b]) begin
                history_order[p] = 1'b1;
              end
            end
          end
          if (AGE_WIDTH'(recent_wait[p][b]) != rfcsb_wait - refsb_age[p][b] || !unit_recent[p][b]) begin
            history_counter[p] = 1'b1;
          end
        end else if (recent_wait[p][b] != '0 || unit_recent[p][b]) begin
          history_counter[p] = 1'b1;
        end
      end
    end
    floor_wrong = unit_interval < interval_floor;
  end

  // SRE wait, counted from the last cycle of the flush, in which neither debt was positive. The
  // debts rise only by the ticks since then, and those ticks are spaced by the floor. The SRE
  // enters the candidate two cycles after the flush, and the last close or refresh of the entry
  // issued before the flush ended.
  localparam int unsigned ENTRY_TICKS_WIDTH = 4;

  age_t                                     entry_age;
  logic [NUM_PC-1:0][ENTRY_TICKS_WIDTH-1:0] entry_ticks;
  logic                                     sre_waiting;
  logic [NUM_PC-1:0]                        entry_debt;
  logic                                     entry_late;

  assign sre_waiting = power_cmd == ROW_SRE;

  always_ff @(posedge clk) begin
    if (power_flush) begin
      entry_age <= age_t'(1);
    end else if (entry_age != '1) begin
      entry_age <= entry_age + 1'b1;
    end
    for (int p = 0; p < NUM_PC; p++) begin
      if (power_flush) begin
        entry_ticks[p] <= ENTRY_TICKS_WIDTH'(unit_tick[p]);
      end else if (unit_tick[p] && entry_ticks[p] != '1) begin
        entry_ticks[p] <= entry_ticks[p] + 1'b1;
      end
    end
  end

  always_comb begin
    entry_debt = '0;
    entry_late = 1'b0;
    for (int p = 0; p < NUM_PC; p++) begin
      for (int b = 0; b < NB; b++) begin
        if (refsb_age[p][b] < maint_age) begin
          entry_late = 1'b1;
        end
      end
    end
    if (sre_waiting) begin
      for (int p = 0; p < NUM_PC; p++) begin
        logic signed [DEBT_WIDTH+1:0] debt;
        span_t                        spacing;
        debt = {{2{stat.debt[p][DEBT_WIDTH-1]}}, stat.debt[p]};
        if (unit_run[p] && debt > $signed({2'b00, entry_ticks[p]})) begin
          entry_debt[p] = 1'b1;
        end
        if (entry_ticks[p] != '0) begin
          spacing = span_t'(unit_count[p]) + span_t'(2) +
              span_t'(entry_ticks[p] - 1'b1) * span_t'(interval_floor);
          if (spacing > span_t'(entry_age) << 1) begin
            entry_debt[p] = 1'b1;
          end
        end
      end
      if (maint_age <= entry_age || interval_t'(entry_age) << 1 > entry_wait ||
          (entry_age > age_t'(2) &&
           maint_age > age_t'((entry_span + interval_t'(1)) >> 1))) begin
        entry_late = 1'b1;
      end
      if (entry_age == '0 || (entry_age == age_t'(1) && maint_cand.valid)) begin
        entry_late = 1'b1;
      end
      if (entry_age >= age_t'(2) && !(maint_cand.valid && power_owned &&
          maint_cand.cmd == ROW_SRE && (entry_age > age_t'(WAIT_WIDTH'('1)) + age_t'(2) ?
          offer_wait == '1 : age_t'(offer_wait) == entry_age - age_t'(2)))) begin
        entry_late = 1'b1;
      end
    end
  end

  // A unit that is urgent while the SRE waits cannot start until the SRE is withdrawn, so its
  // urgency bound runs from then. The register rule for self-refresh leaves that delay within
  // the floor.
  logic [NUM_PC-1:0] held_wrong;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PC; p++) begin
      if (!at_limit[p] || !unit_run[p]) begin
        held_slots[p] <= '0;
      end else if (sre_waiting && !maint_issue && held_slots[p] < interval_floor) begin
        held_slots[p] <= held_slots[p] + interval_t'(2);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PC; p++) begin
      held_wrong[p] = (sre_waiting && unit_run[p] && at_limit[p] && held_slots[p] != unit_count[p]) ||
          (held_slots[p] != '0 &&
           span_t'(held_slots[p]) + span_t'(urgency_bound) + span_t'(2) > span_t'(interval_floor));
    end
  end

  // In per-bank mode a bank is refreshed once in a round, so no REFSB goes to a bank already done.
  logic refsb_repeat;

  assign refsb_repeat = maint_issue && maint_cand.cmd == ROW_REFSB &&
      (round_done[maint_cand.pc][maint_cand.bank[1:0]] ||
       last_refreshed[maint_cand.pc][maint_cand.bank[1:0]]);

  always_comb begin
    if (rst_n) begin
      check_round : assert (!refsb_repeat);
      check_debt_limit : assert (over_limit == '0);
      check_pull_in_limit : assert (under_pull_in == '0);
`ifndef DEBT_ONLY
      check_target_owed : assert (target_done == '0);
      check_urgent_in_time : assert (urgent_late == '0);
      check_pull_in_start : assert (pull_in_late == '0);
      check_settle : assert (settle_long == '0);
      check_owner : assert (owner <= 2'd2 && owner_stray == '0 && !power_stray);
      check_ready_wait : assert (ready_long == '0 && !ready_after_long);
      check_history_debt : assert (history_debt == '0);
      check_history_spacing : assert (history_spacing == '0);
      check_history_order : assert (history_order == '0);
      check_history_counter : assert (history_counter == '0);
      check_history_target : assert (history_target == '0);
      check_history_clear : assert (history_clear == '0);
      check_floor : assert (!floor_wrong);
      check_entry_rule :
      assert ((!power_to_self_ref || entry_fits) &&
              (power_to_self_ref || !(power_flush || sre_waiting || power_sleep)));
      check_entry_debt : assert (entry_debt == '0);
      check_entry_wait : assert (!entry_late);
      check_entry_held : assert (held_wrong == '0);
`endif
      cover_urgent : cover (at_limit[0] && !rcfg.refresh.per_bank);
      cover_urgent_per_bank : cover (at_limit[1] && rcfg.refresh.per_bank);
      cover_act_held : cover (act_request[0] && act_hold[0]);
      cover_entry_debt : cover (sre_waiting && unit_run[0] && $signed(stat.debt[0]) > 0);
    end
  end

`ifndef SYNTHESIS
  a_round :
  assert property (@(posedge clk) rst_n |-> !refsb_repeat);
  a_target_owed :
  assert property (@(posedge clk) rst_n |-> target_done == '0);
  a_debt_limit :
  assert property (@(posedge clk) rst_n |-> over_limit == '0);
  a_pull_in_limit :
  assert property (@(posedge clk) rst_n |-> under_pull_in == '0);
  a_urgent_in_time :
  assert property (@(posedge clk) rst_n |-> urgent_late == '0);
  a_pull_in_start :
  assert property (@(posedge clk) rst_n |-> pull_in_late == '0);
  a_settle :
  assert property (@(posedge clk) rst_n |-> settle_long == '0);
  a_owner :
  assert property (@(posedge clk) rst_n |-> owner <= 2'd2 && owner_stray == '0 && !power_stray);
  a_ready_wait :
  assert property (@(posedge clk) rst_n |-> ready_long == '0 && !ready_after_long);
  a_history :
  assert property (@(posedge clk) rst_n |-> (history_debt | history_spacing | history_order |
      history_counter | history_target | history_clear) == '0 && !floor_wrong);
  a_entry :
  assert property (@(posedge clk) rst_n |-> (!power_to_self_ref || entry_fits) &&
      (power_to_self_ref || !(power_flush || sre_waiting || power_sleep)) && entry_debt == '0 &&
      !entry_late && held_wrong == '0);
`endif

endmodule
