module thb_refresh_formal_unit
  import thb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input thb_rcfg_t rcfg,
    input logic init_done,
    input logic [TEMP_WIDTH-1:0] temp,
    input logic cattrip,
    input logic [NUM_PC-1:0][3:0] bank_open,
    input logic [NUM_PC-1:0][3:0] bank_queued,
    input logic fe_idle,
    input logic [NUM_PC-1:0] sched_idle,
    input logic dp_idle,
    output logic [NUM_PC-1:0][3:0] ref_block,
    output logic [NUM_PC-1:0] act_hold,
    output thb_row_cand_t maint_cand,
    input logic maint_issue,
    output thb_ref_stat_t stat,
    output thb_irq_t irq_event,
    output logic [NUM_PC-1:0] unit_valid,
    output thb_row_cmd_e [NUM_PC-1:0] unit_cmd,
    output logic power_owned,
    output logic [NUM_PC-1:0] unit_run,
    output logic [NUM_PC-1:0] unit_busy,
    output logic [NUM_PC-1:0][TIMING_WIDTH-1:0] unit_settle,
    output logic [NUM_PC-1:0][REFI_WIDTH+1:0] unit_count,
    output logic [NUM_PC-1:0][3:0] unit_round_done,
    output logic [NUM_PC-1:0][3:0] unit_last,
    output logic [NUM_PC-1:0][1:0] unit_target,
    output logic [NUM_PC-1:0] unit_per_bank,
    output logic [NUM_PC-1:0][MAX_BANK_WIDTH-1:0] unit_bank,
    output logic [NUM_PC-1:0][TIMING_WIDTH+1:0] unit_ready_wait,
    output logic [TIMING_WIDTH+1:0] ready_after_close,
    output logic [TIMING_WIDTH+1:0] ready_after_settle,
    output logic [1:0] owner,
    output logic [NUM_PC-1:0] unit_tick,
    output logic [NUM_PC-1:0] unit_clear,
    output logic [NUM_PC-1:0][3:0] unit_recent,
    output logic [NUM_PC-1:0][3:0][LONG_TIMING_WIDTH-2:0] unit_recent_wait,
    output logic [REFI_WIDTH+1:0] unit_interval,
    output logic power_valid,
    output thb_row_cmd_e power_cmd,
    output logic power_pc,
    output logic power_sleep,
    output logic power_flush,
    output logic power_to_self_ref
);

  localparam thb_cfg_t CFG = '{NUM_BANKS: 4, QUEUE_DEPTH: 8, ROW_WIDTH: 14, AXI_ID_WIDTH: 8};

  thb_refresh #(
      .CFG(CFG)
  ) u_refresh (
      .clk        (clk),
      .rst_n      (rst_n),
      .rcfg       (rcfg),
      .init_done  (init_done),
      .temp       (temp),
      .cattrip    (cattrip),
      .bank_open  (bank_open),
      .bank_queued(bank_queued),
      .fe_idle    (fe_idle),
      .sched_idle (sched_idle),
      .dp_idle    (dp_idle),
      .ref_block  (ref_block),
      .act_hold   (act_hold),
      .maint_cand (maint_cand),
      .maint_issue(maint_issue),
      .stat       (stat),
      .irq_event  (irq_event)
  );

  // requests of the units, for the harness grant timers, and their state, for the invariants
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_unit
    assign unit_valid[pc]  = u_refresh.g_pc[pc].u_pc.req_valid;
    assign unit_cmd[pc]    = u_refresh.g_pc[pc].u_pc.req_cmd;
    assign unit_run[pc]    = u_refresh.g_pc[pc].u_pc.run;
    assign unit_busy[pc]   = u_refresh.g_pc[pc].u_pc.busy;
    assign unit_settle[pc] = u_refresh.g_pc[pc].u_pc.settle;
    assign unit_count[pc]  = u_refresh.g_pc[pc].u_pc.count;
    assign unit_round_done[pc] = u_refresh.g_pc[pc].u_pc.round_done;
    assign unit_last[pc] = u_refresh.g_pc[pc].u_pc.last_refreshed;
    assign unit_target[pc] = u_refresh.g_pc[pc].u_pc.target;
    assign unit_per_bank[pc] = u_refresh.g_pc[pc].u_pc.per_bank_q;
    assign unit_bank[pc] = u_refresh.g_pc[pc].u_pc.req_bank;
    assign unit_ready_wait[pc] = u_refresh.g_pc[pc].u_pc.ready_wait;
    assign unit_tick[pc] = u_refresh.g_pc[pc].u_pc.tick;
    assign unit_clear[pc] = u_refresh.g_pc[pc].u_pc.clear;
    assign unit_recent[pc] = u_refresh.g_pc[pc].u_pc.recent;
    assign unit_recent_wait[pc] = u_refresh.g_pc[pc].u_pc.recent_wait;
  end

  assign owner              = u_refresh.owner;
  assign unit_interval      = u_refresh.interval;
  assign power_valid        = u_refresh.power_valid;
  assign power_cmd          = u_refresh.power_cmd;
  assign power_pc           = u_refresh.power_pc;
  assign power_sleep        = u_refresh.clear_units || u_refresh.power_cmd == ROW_SRE;
  assign power_flush        = u_refresh.flush;
  assign power_to_self_ref  = u_refresh.u_power.to_self_ref;
  assign ready_after_close  = u_refresh.ready_after_close;
  assign ready_after_settle = u_refresh.ready_after_settle;
  assign power_owned        = owner == '0;

endmodule
