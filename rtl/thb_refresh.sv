module thb_refresh
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the refresh, power, close, exit, tRP, tRFCSB and tREFI fields are read here
    input  thb_rcfg_t                                         rcfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                              init_done,
    input  logic          [TEMP_WIDTH-1:0]                    temp,
    input  logic                                              cattrip,
    input  logic          [    NUM_PC-1:0][CFG.NUM_BANKS-1:0] bank_open,
    input  logic          [    NUM_PC-1:0][CFG.NUM_BANKS-1:0] bank_queued,
    input  logic                                              fe_idle,
    input  logic          [    NUM_PC-1:0]                    sched_idle,
    input  logic                                              dp_idle,
    output logic          [    NUM_PC-1:0][CFG.NUM_BANKS-1:0] ref_block,
    output logic          [    NUM_PC-1:0]                    act_hold,
    output thb_row_cand_t                                     maint_cand,
    input  logic                                              maint_issue,
    output thb_ref_stat_t                                     stat,
    output thb_irq_t                                          irq_event
);

  localparam int unsigned NB = CFG.NUM_BANKS;
  localparam int unsigned BANK_SHIFT = $clog2(NB);
  localparam int unsigned INTERVAL_WIDTH = REFI_WIDTH + 2;
  localparam int unsigned MAX_POSTPONE = 8;
  localparam int unsigned READY_WIDTH = TIMING_WIDTH + 2;

  // requester index at the maintenance candidate
  localparam int unsigned REQ_POWER = 0;
  localparam int unsigned REQ_PC0 = 1;
  localparam int unsigned NUM_REQ = 1 + NUM_PC;
  localparam int unsigned REQ_WIDTH = $clog2(NUM_REQ);

  logic                                                   cattrip_seen;
  logic                                                   shutdown;
  thb_rate_e                                              rate;
  logic          [INTERVAL_WIDTH-1:0]                     scaled;
  logic          [INTERVAL_WIDTH-1:0]                     interval;
  logic signed   [    DEBT_WIDTH-1:0]                     limit;
  logic signed   [    DEBT_WIDTH-1:0]                     pull_in;
  logic                                                   run;
  logic                                                   clear;
  logic                                                   all_idle;
  logic          [   READY_WIDTH-1:0]                     write_recovery;
  logic          [   READY_WIDTH-1:0]                     column_close;
  logic          [   READY_WIDTH-1:0]                     close_slots;
  logic          [   READY_WIDTH-1:0]                     ready_after_close;
  logic          [   READY_WIDTH-1:0]                     ready_after_settle;

  thb_row_cand_t                                          cand;
  logic                                                   power_valid;
  thb_row_cmd_e                                           power_cmd;
  logic                                                   power_pc;
  logic          [       NUM_REQ-1:0]                     issued;
  logic          [     REQ_WIDTH-1:0]                     owner;
  logic          [     REQ_WIDTH-1:0]                     pick;
  logic                                                   load;
  thb_row_cmd_e                                           next_cmd;
  logic                                                   next_pc;
  logic          [MAX_BANK_WIDTH-1:0]                     next_bank;
  logic          [       NUM_REQ-1:0]                     offer;
  logic                                                   switch_unit;
  logic                                                   drop_unit;
  logic                                                   drop_power;
  logic                                                   any_urgent;
  logic          [        NUM_PC-1:0]                     continuing;
  logic          [        NUM_PC-1:0]                     unit_next;
  thb_row_cmd_e  [        NUM_PC-1:0]                     unit_next_cmd;
  logic          [        NUM_PC-1:0][MAX_BANK_WIDTH-1:0] unit_next_bank;
  logic          [        NUM_PC-1:0]                     unit_request;
  logic          [        NUM_PC-1:0]                     urgent_request;
  logic          [        NUM_PC-1:0]                     unit_choice;
  logic                                                   pick_valid;
  logic                                                   last_pc;

  logic          [        NUM_PC-1:0]                     unit_busy;
  logic          [        NUM_PC-1:0]                     unit_withdraw;
  logic          [        NUM_PC-1:0]                     unit_want;
  logic          [        NUM_PC-1:0]                     unit_due;
  logic          [        NUM_PC-1:0]                     unit_wake;
  logic          [        NUM_PC-1:0]                     unit_urgent;
  logic          [        NUM_PC-1:0][            NB-1:0] unit_block;
  logic signed   [    DEBT_WIDTH-1:0]                     unit_debt          [NUM_PC];

  logic                                                   block_all;
  logic                                                   allow_units;
  logic                                                   flush;
  logic                                                   clear_units;
  logic          [  TIMING_WIDTH+1:0]                     wake_lead;
  logic                                                   xs_window;
  logic                                                   pd_window;
  logic                                                   freeze_units;
  thb_power_e                                             power;
  logic                                                   shutdown_done;

  logic          [        NUM_PC-1:0]                     debt_ok;
  logic          [        NUM_PC-1:0]                     ref_offered;
  logic                                                   cand_waiting;
  logic                                                   urgent_passed;
  logic signed   [    DEBT_WIDTH-1:0]                     limit_prev;
  logic          [        NUM_PC-1:0][            NB-1:0] block_prev;
  logic          [        NUM_PC-1:0][            NB-1:0] held_prev;
  logic          [        NUM_PC-1:0][            NB-1:0] open_prev;
  logic          [            NB-1:0]                     refresh_banks;
  logic          [        NUM_PC-1:0]                     debt_kept;
  logic          [        NUM_PC-1:0]                     refresh_open;
  logic          [        NUM_PC-1:0]                     opened_blocked;
  logic          [        NUM_PC-1:0]                     requests_prev;
  logic          [        NUM_PC-1:0]                     pull_in_issue;
  logic                                                   unit_refresh;

  // shutdown is sticky until reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cattrip_seen <= 1'b0;
    end else begin
      cattrip_seen <= cattrip_seen || cattrip;
    end
  end

  assign shutdown = cattrip_seen;

  // interval for the current TEMP code
  assign rate = rcfg.refresh.temp_rate[temp];

  always_comb begin
    case (rate)
      RATE_QUARTER: scaled = INTERVAL_WIDTH'(rcfg.timing.trefi) << 2;
      RATE_HALF: scaled = INTERVAL_WIDTH'(rcfg.timing.trefi) << 1;
      RATE_DOUBLE: scaled = INTERVAL_WIDTH'(rcfg.timing.trefi >> 1);
      RATE_QUAD: scaled = INTERVAL_WIDTH'(rcfg.timing.trefi >> 2);
      default: scaled = INTERVAL_WIDTH'(rcfg.timing.trefi);
    endcase
    if (rcfg.refresh.per_bank) begin
      scaled = scaled >> BANK_SHIFT;
    end
  end

  // Intervals under one cycle run at one refresh a cycle. The reset value is the longest interval,
  // so the timers see no refresh owed before the first load.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval <= '1;
    end else if (scaled < INTERVAL_WIDTH'(NUM_SLOTS)) begin
      interval <= INTERVAL_WIDTH'(NUM_SLOTS);
    end else begin
      interval <= scaled;
    end
  end

  // limits in commands
  always_comb begin
    if (rcfg.refresh.postpone == '0) begin
      limit = DEBT_WIDTH'(1);
    end else if (rcfg.refresh.postpone > 4'(MAX_POSTPONE)) begin
      limit = DEBT_WIDTH'(MAX_POSTPONE);
    end else begin
      limit = DEBT_WIDTH'(rcfg.refresh.postpone);
    end
  end

  assign pull_in = DEBT_WIDTH'(rcfg.refresh.pull_in);

  // Cycles, less one, from a close to the REFSB that the target bank's own rules allow. The
  // close time is max(tRAS, tCCD + max(tRTP, WL + 2 + tWR)).
  assign write_recovery = READY_WIDTH'(rcfg.timing.wl) + READY_WIDTH'(2) +
      READY_WIDTH'(rcfg.timing.twr);
  assign column_close = READY_WIDTH'(rcfg.timing.tccd) +
      ((READY_WIDTH'(rcfg.timing.trtp) > write_recovery) ? READY_WIDTH'(rcfg.timing.trtp)
                                                          : write_recovery);
  assign close_slots = (READY_WIDTH'(rcfg.timing.tras) > column_close) ?
      READY_WIDTH'(rcfg.timing.tras) : column_close;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_after_close  <= '0;
      ready_after_settle <= '0;
    end else begin
      ready_after_close  <= (READY_WIDTH'(rcfg.timing.trp) - 1'b1) >> 1;
      ready_after_settle <= (close_slots + READY_WIDTH'(rcfg.timing.trp) - 1'b1) >> 1;
    end
  end

  assign all_idle = fe_idle && (&sched_idle) && dp_idle;
  assign run = rcfg.refresh.enable && init_done && !clear_units && !freeze_units;
  assign clear = !init_done || clear_units;

  // per pseudo-channel refresh
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_pc
    thb_refresh_pc #(
        .NUM_BANKS     (NB),
        .INTERVAL_WIDTH(INTERVAL_WIDTH),
        .READY_WIDTH   (READY_WIDTH)
    ) u_pc (
        .clk               (clk),
        .rst_n             (rst_n),
        .run               (run),
        .clear             (clear),
        .restart           (!init_done),
        .allow             (allow_units && run),
        .flush             (flush),
        .pull_enable       (!shutdown),
        .interval          (interval),
        .per_bank          (rcfg.refresh.per_bank),
        .limit             (limit),
        .pull_in           (pull_in),
        .tccd              (rcfg.timing.tccd),
        .trfcsb            (rcfg.timing.trfcsb),
        .wake_lead         (wake_lead),
        .xs_window         (xs_window),
        .pd_window         (pd_window),
        .ready_after_close (ready_after_close),
        .ready_after_settle(ready_after_settle),
        .bank_open         (bank_open[pc]),
        .bank_queued       (bank_queued[pc]),
        .sched_idle        (sched_idle[pc]),
        .next_valid        (unit_next[pc]),
        .next_cmd          (unit_next_cmd[pc]),
        .next_bank         (unit_next_bank[pc]),
        .issued            (issued[REQ_PC0+pc]),
        .block             (unit_block[pc]),
        .busy              (unit_busy[pc]),
        .withdraw          (unit_withdraw[pc]),
        .want              (unit_want[pc]),
        .due               (unit_due[pc]),
        .wake              (unit_wake[pc]),
        .urgent            (unit_urgent[pc]),
        .act_hold          (act_hold[pc]),
        .debt              (unit_debt[pc])
    );
  end

  // power states and shutdown
  assign any_urgent = run && unit_urgent != '0;

  thb_refresh_power u_power (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .cfg          (rcfg.power),
      .txp          (rcfg.timing.txp),
      .tcke         (rcfg.timing.tcke),
      .txs          (rcfg.timing.txs),
      .shutdown     (shutdown),
      .all_idle     (all_idle),
      .units_busy   (|unit_busy),
      .units_want   (|unit_want),
      .any_urgent   (any_urgent),
      .any_due      (|unit_due),
      .any_wake     (|unit_wake),
      .req_valid    (power_valid),
      .req_cmd      (power_cmd),
      .req_pc       (power_pc),
      .issued       (issued[REQ_POWER]),
      .block_all    (block_all),
      .allow_units  (allow_units),
      .flush        (flush),
      .clear_units  (clear_units),
      .wake_lead    (wake_lead),
      .xs_window    (xs_window),
      .pd_window    (pd_window),
      .freeze_units (freeze_units),
      .power        (power),
      .shutdown_done(shutdown_done)
  );

  // Arbitration, power first, then urgent units, then the other units. A waiting unit command gives
  // the candidate up to an urgent command of the other unit, so two urgent units take turns and
  // neither waits out the other's tRFC. Without an urgent unit, a unit whose PRE issues keeps the
  // candidate for its refresh. A power command that the power manager withdraws leaves the candidate at once.
  assign switch_unit = cand.valid && !maint_issue && owner != REQ_WIDTH'(REQ_POWER) &&
      urgent_request[!cand.pc];
  assign drop_unit = cand.valid && !maint_issue && owner != REQ_WIDTH'(REQ_POWER) &&
      (!run || unit_withdraw[cand.pc]);
  assign drop_power = cand.valid && !maint_issue && owner == REQ_WIDTH'(REQ_POWER) && !power_valid;
  assign load = !cand.valid || maint_issue || switch_unit || drop_unit || drop_power;
  assign offer[REQ_POWER] = power_valid && !(maint_issue && owner == REQ_WIDTH'(REQ_POWER));

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_offer
    assign offer[REQ_PC0+pc] = unit_next[pc];
    assign continuing[pc] = maint_issue && owner == REQ_WIDTH'(REQ_PC0 + pc) && unit_next[pc];
  end

  assign unit_request   = offer[REQ_PC0+:NUM_PC];
  assign urgent_request = unit_request & unit_urgent;

  always_comb begin
    if (urgent_request != '0) begin
      unit_choice = urgent_request;
    end else if (continuing != '0) begin
      unit_choice = continuing;
    end else begin
      unit_choice = unit_request;
    end
  end

  always_comb begin
    pick_valid = 1'b1;
    pick = REQ_WIDTH'(REQ_POWER);
    if (offer[REQ_POWER]) begin
      pick = REQ_WIDTH'(REQ_POWER);
    end else if (unit_choice[1] && (!last_pc || !unit_choice[0])) begin
      pick = REQ_WIDTH'(REQ_PC0 + 1);
    end else if (unit_choice[0]) begin
      pick = REQ_WIDTH'(REQ_PC0);
    end else begin
      pick_valid = 1'b0;
    end
  end

  always_comb begin
    next_cmd  = ROW_NOP;
    next_pc   = 1'b0;
    next_bank = '0;
    if (pick == REQ_WIDTH'(REQ_POWER)) begin
      next_cmd = power_cmd;
      next_pc  = power_pc;
    end
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (pick == REQ_WIDTH'(REQ_PC0 + pc)) begin
        next_cmd  = unit_next_cmd[pc];
        next_pc   = 1'(pc);
        next_bank = unit_next_bank[pc];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand <= '0;
      owner <= '0;
      last_pc <= 1'b0;
    end else if (load) begin
      cand.valid <= pick_valid;
      if (pick_valid) begin
        cand.cmd <= next_cmd;
        cand.pc <= next_pc;
        cand.bank <= next_bank;
        cand.row <= '0;
        owner <= pick;
        if (pick != REQ_WIDTH'(REQ_POWER)) begin
          last_pc <= next_pc;
        end
      end
    end
  end

  // The register reloads only at the end of the cycle in which REF_EN falls, so a unit's command
  // is kept from issuing in that cycle by its valid bit. The gate reads flops alone, because the
  // valid bit starts the issue path. Self-refresh and shutdown stop the units with no unit command
  // here, since no unit is busy when an SRE issues and no unit offers one after the last PREA of a
  // shutdown.
  always_comb begin
    maint_cand = cand;
    maint_cand.valid = cand.valid && (rcfg.refresh.enable || owner == REQ_WIDTH'(REQ_POWER));
  end

  for (genvar index = 0; index < NUM_REQ; index++) begin : g_grant
    assign issued[index] = maint_issue && owner == REQ_WIDTH'(index);
  end

  // blocks and status
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_block
    assign ref_block[pc] = unit_block[pc] | {NB{block_all}};
    assign stat.debt[pc] = unit_debt[pc];
  end

  assign stat.shutdown = shutdown;
  assign stat.shutdown_done = shutdown_done;
  assign stat.power = power;

  always_comb begin
    irq_event = '0;
    irq_event.cattrip = cattrip && !cattrip_seen;
  end

  // assertion helpers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_prev    <= '0;
      block_prev    <= '0;
      held_prev     <= '0;
      open_prev     <= '0;
      requests_prev <= '0;
    end else begin
      limit_prev    <= limit;
      block_prev    <= ref_block;
      held_prev     <= ref_block & block_prev;
      open_prev     <= bank_open;
      requests_prev <= ~sched_idle;
    end
  end

  always_comb begin
    refresh_banks = '1;
    if (cand.cmd == ROW_REFSB) begin
      refresh_banks = NB'(1) << cand.bank;
    end
  end

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_helper
    assign debt_ok[pc] = unit_debt[pc] <= limit;
    assign debt_kept[pc] = debt_ok[pc] || limit != limit_prev;
    assign ref_offered[pc] = cand.valid && cand.pc == 1'(pc) &&
        cand.cmd inside {ROW_REF, ROW_REFSB};
    assign refresh_open[pc] = ref_offered[pc] && (refresh_banks & bank_open[pc]) != '0;
    assign opened_blocked[pc] = (bank_open[pc] & ~open_prev[pc] & held_prev[pc]) != '0;
    assign pull_in_issue[pc] = issued[REQ_PC0+pc] && !unit_due[pc];
  end

  assign cand_waiting = cand.valid && !maint_issue && !switch_unit && !drop_unit && !drop_power;
  assign urgent_passed = cand.valid && owner != REQ_WIDTH'(REQ_POWER) &&
      !unit_urgent[cand.pc] && urgent_request != '0;
  assign unit_refresh = maint_issue && owner != REQ_WIDTH'(REQ_POWER) &&
      cand.cmd inside {ROW_REF, ROW_REFSB};

`ifndef SYNTHESIS
  // the reset only disables these checks
  // verilator lint_off SYNCASYNCNET
  candidate_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cand_waiting |=> $stable(cand));

  urgent_first :
  assert property (@(posedge clk) disable iff (!rst_n) urgent_passed |-> load);

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_check
    debt_never_past_limit :
    assert property (@(posedge clk) disable iff (!rst_n) debt_ok[pc] |=> debt_kept[pc]);

    refresh_to_closed_banks :
    assert property (@(posedge clk) disable iff (!rst_n) !refresh_open[pc]);

    no_activate_when_blocked :
    assert property (@(posedge clk) disable iff (!rst_n) !opened_blocked[pc]);

    // a request seen in the previous cycle has withdrawn any pull-in by now
    pull_in_gives_way :
    assert property (@(posedge clk) disable iff (!rst_n)
        pull_in_issue[pc] |-> sched_idle[pc] || !requests_prev[pc]);
  end

  no_command_after_shutdown :
  assert property (@(posedge clk) disable iff (!rst_n) shutdown_done |-> !maint_issue);

  shutdown_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) stat.shutdown |=> stat.shutdown);

  power_candidate_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand.valid && owner == REQ_WIDTH'(REQ_POWER) |->
      cand.cmd == power_cmd && cand.pc == power_pc);

  // run falls with REF_EN and at the end of the shutdown's close
  no_refresh_once_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) unit_refresh |-> run);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
