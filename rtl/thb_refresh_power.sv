module thb_refresh_power
  import thb_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 init_done,
    input  thb_pwr_cfg_t                         cfg,
    input  logic         [     TIMING_WIDTH-1:0] txp,
    input  logic         [     TIMING_WIDTH-1:0] tcke,
    input  logic         [LONG_TIMING_WIDTH-1:0] txs,
    input  logic                                 shutdown,
    input  logic                                 all_idle,
    input  logic                                 units_busy,
    input  logic                                 units_want,
    input  logic                                 any_urgent,
    input  logic                                 any_due,
    input  logic                                 any_wake,
    output logic                                 req_valid,
    output thb_row_cmd_e                         req_cmd,
    output logic                                 req_pc,
    input  logic                                 issued,
    output logic                                 block_all,
    output logic                                 allow_units,
    output logic                                 flush,
    output logic                                 clear_units,
    output logic         [     TIMING_WIDTH+1:0] wake_lead,
    output logic                                 xs_window,
    output logic                                 pd_window,
    output logic                                 freeze_units,
    output thb_power_e                           power,
    output logic                                 shutdown_done
);

  localparam int unsigned SETTLE_CYCLES = 2;

  // A request accepted up to two cycles after CATTRIP still reaches the DRAM, so self-refresh is
  // kept at shutdown only once the channel has stayed idle past that window.
  localparam int unsigned SHUTDOWN_WAIT_CYCLES = 4;
  localparam int unsigned WAIT_WIDTH = 3;

  // Slots of wake lead beyond tCKE + tXP. They cover the two cycles from the wake to the PDX in
  // the candidate register, the slot of the PDX and a wake threshold one cycle behind the interval.
  localparam int unsigned WAKE_GUARD_SLOTS = 8;
  localparam int unsigned LEAD_WIDTH = TIMING_WIDTH + 2;
  localparam int unsigned HOLD_WIDTH = LONG_TIMING_WIDTH - 1;
  localparam int unsigned EXIT_WIDTH = LONG_TIMING_WIDTH + 1;

  typedef enum logic [3:0] {
    PW_ACTIVE,
    PW_PDE,
    PW_POWER_DOWN,
    PW_PDX,
    PW_CLOSE_WAIT,
    PW_CLOSE_SETTLE,
    PW_PREA0,
    PW_PREA1,
    PW_FLUSH,
    PW_SRE,
    PW_SELF_REF,
    PW_SRX,
    PW_SRX_HOLD,
    PW_DONE
  } state_e;

  state_e                     state;
  state_e                     state_next;
  logic                       block_all_q;
  logic                       to_self_ref;
  logic                       by_request;
  logic   [SR_IDLE_WIDTH-1:0] idle_count;
  logic   [PD_IDLE_WIDTH-1:0] quiet_count;
  logic   [   WAIT_WIDTH-1:0] wait_count;
  logic   [   HOLD_WIDTH-1:0] xs_cycles;
  logic   [   HOLD_WIDTH-1:0] hold_count;
  logic                       pd_go;
  logic                       pd_abort;
  logic                       sr_idle_reached;
  logic                       sr_go;
  logic                       sr_abort;
  logic                       sr_leave;
  logic                       close_abort;

  // idle time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count <= '0;
    end else if (!all_idle || !init_done) begin
      idle_count <= '0;
    end else if (idle_count != '1) begin
      idle_count <= idle_count + 1'b1;
    end
  end

  // power-down counts only idle cycles with no refresh owed or running
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_count <= '0;
    end else if (!all_idle || !init_done || any_wake || units_busy) begin
      quiet_count <= '0;
    end else if (quiet_count != '1) begin
      quiet_count <= quiet_count + 1'b1;
    end
  end

  assign sr_idle_reached = cfg.sr_enable && idle_count >= cfg.sr_idle;
  assign sr_go = init_done && !shutdown && all_idle && (sr_idle_reached || cfg.sr_request);
  assign pd_go = init_done && !shutdown && all_idle && cfg.pd_enable && quiet_count >= cfg.pd_idle &&
      !any_wake && !units_busy && !units_want;
  assign pd_abort = !all_idle || any_wake || units_want || shutdown;
  assign sr_abort = shutdown || !all_idle || (by_request && !cfg.sr_request);
  assign sr_leave = !all_idle || (!shutdown && by_request && !cfg.sr_request);
  assign close_abort = (to_self_ref && sr_abort) || any_urgent;

  // exit timings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xs_cycles <= '0;
      wake_lead <= '0;
    end else begin
      xs_cycles <= HOLD_WIDTH'(txs >> 1);
      wake_lead <= LEAD_WIDTH'(txp) + LEAD_WIDTH'(tcke) + LEAD_WIDTH'(WAKE_GUARD_SLOTS);
    end
  end

  // power state machine
  // An entry is abandoned while a refresh is urgent and tried again later. A PDE or PREA that
  // has not issued is withdrawn from the candidate register, so no refresh waits behind it.
  always_comb begin
    state_next = state;
    case (state)
      PW_ACTIVE: begin
        if (shutdown) begin
          if (!init_done) begin
            state_next = PW_DONE;
          end else if (all_idle && !units_busy && !any_urgent) begin
            state_next = PW_CLOSE_WAIT;
          end
        end else if (sr_go && !any_urgent) begin
          state_next = PW_CLOSE_WAIT;
        end else if (pd_go) begin
          state_next = PW_PDE;
        end
      end
      // A PDE that issues in the cycle a unit wakes goes straight on to the PDX.
      PW_PDE: begin
        if (issued) begin
          state_next = pd_abort ? PW_PDX : PW_POWER_DOWN;
        end else if (pd_abort) begin
          state_next = PW_ACTIVE;
        end
      end
      PW_POWER_DOWN: begin
        if (!all_idle || any_wake || shutdown || sr_go) begin
          state_next = PW_PDX;
        end
      end
      PW_PDX: begin
        if (issued) begin
          state_next = PW_ACTIVE;
        end
      end
      PW_CLOSE_WAIT: begin
        if (close_abort) begin
          state_next = PW_ACTIVE;
        end else if (!units_busy) begin
          state_next = PW_CLOSE_SETTLE;
        end
      end
      PW_CLOSE_SETTLE: begin
        if (close_abort) begin
          state_next = PW_ACTIVE;
        end else if (wait_count == '0) begin
          state_next = PW_PREA0;
        end
      end
      PW_PREA0: begin
        if (issued) begin
          state_next = PW_PREA1;
        end else if (close_abort) begin
          state_next = PW_ACTIVE;
        end
      end
      PW_PREA1: begin
        if (issued) begin
          state_next = to_self_ref ? PW_FLUSH : PW_DONE;
        end else if (close_abort) begin
          state_next = PW_ACTIVE;
        end
      end
      PW_FLUSH: begin
        if (!units_busy && sr_abort) begin
          state_next = PW_ACTIVE;
        end else if (!units_busy && !any_due) begin
          state_next = PW_SRE;
        end
      end
      // A request withdraws the SRE from the candidate register like a pull-in, so it never waits
      // for tXS. A debt that rises in the wait stays, because both debts restart after the SRX.
      PW_SRE: begin
        if (issued) begin
          state_next = PW_SELF_REF;
        end else if (sr_abort) begin
          state_next = PW_ACTIVE;
        end
      end
      PW_SELF_REF: begin
        if (sr_leave) begin
          state_next = PW_SRX;
        end else if (shutdown && wait_count == WAIT_WIDTH'(SHUTDOWN_WAIT_CYCLES)) begin
          state_next = PW_DONE;
        end
      end
      PW_SRX: begin
        if (issued) begin
          state_next = PW_SRX_HOLD;
        end
      end
      PW_SRX_HOLD: begin
        if (hold_count <= HOLD_WIDTH'(1)) begin
          state_next = PW_ACTIVE;
        end
      end
      PW_DONE: begin
        state_next = PW_DONE;
      end
      default: begin
        state_next = PW_ACTIVE;
      end
    endcase
  end

  // The bank block is registered from the next state, because its decode fans out to every
  // bank block and from there into the schedulers' candidate registers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= PW_ACTIVE;
      block_all_q <= 1'b0;
    end else begin
      state <= state_next;
      block_all_q <= state_next inside {PW_CLOSE_SETTLE, PW_PREA0, PW_PREA1, PW_FLUSH, PW_SRE,
          PW_DONE};
    end
  end

  // entry kind and wait counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      to_self_ref <= 1'b0;
      by_request  <= 1'b0;
      wait_count  <= '0;
      hold_count  <= '0;
    end else begin
      case (state)
        PW_ACTIVE: begin
          if (shutdown) begin
            if (init_done && all_idle && !units_busy && !any_urgent) begin
              to_self_ref <= 1'b0;
            end
          end else if (sr_go && !any_urgent) begin
            to_self_ref <= 1'b1;
            by_request  <= !sr_idle_reached;
          end
        end
        PW_CLOSE_WAIT: begin
          wait_count <= WAIT_WIDTH'(SETTLE_CYCLES);
        end
        PW_CLOSE_SETTLE: begin
          if (!close_abort && wait_count != '0) begin
            wait_count <= wait_count - 1'b1;
          end
        end
        PW_SRE: begin
          if (issued) begin
            wait_count <= '0;
          end
        end
        PW_SELF_REF: begin
          if (!sr_leave && shutdown && wait_count != WAIT_WIDTH'(SHUTDOWN_WAIT_CYCLES)) begin
            wait_count <= wait_count + 1'b1;
          end
        end
        // The counters stay clear to the first cycle in which tXS has passed in both slots.
        PW_SRX: begin
          hold_count <= xs_cycles;
        end
        PW_SRX_HOLD: begin
          hold_count <= hold_count - 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // power state seen by the device
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power <= PWR_ACTIVE;
    end else if (issued) begin
      case (req_cmd)
        ROW_PDE: power <= PWR_POWER_DOWN;
        ROW_SRE: power <= PWR_SELF_REF;
        ROW_PDX, ROW_SRX: power <= PWR_ACTIVE;
        default: power <= power;
      endcase
    end
  end

  // commands
  always_comb begin
    req_valid = 1'b1;
    req_cmd = ROW_NOP;
    req_pc = 1'b0;
    case (state)
      PW_PDE: begin
        req_valid = !pd_abort;
        req_cmd   = ROW_PDE;
      end
      PW_PDX:  req_cmd = ROW_PDX;
      PW_PREA0: begin
        req_valid = !close_abort;
        req_cmd   = ROW_PREA;
      end
      PW_PREA1: begin
        req_valid = !close_abort;
        req_cmd   = ROW_PREA;
        req_pc    = 1'b1;
      end
      PW_SRE: begin
        req_valid = !sr_abort;
        req_cmd   = ROW_SRE;
      end
      PW_SRX:  req_cmd = ROW_SRX;
      default: req_valid = 1'b0;
    endcase
  end

  assign block_all = block_all_q;
  // Refresh may start while a PDX or a self-refresh close waits in the candidate, so the power
  // command and the refresh settle overlap.
  assign allow_units = state inside {PW_ACTIVE, PW_PDX, PW_FLUSH} || ((to_self_ref || any_urgent) &&
      state inside {PW_CLOSE_WAIT, PW_CLOSE_SETTLE, PW_PREA0, PW_PREA1});
  assign flush = state == PW_FLUSH;
  assign clear_units = state inside {PW_SELF_REF, PW_SRX, PW_SRX_HOLD};
  assign freeze_units = state == PW_DONE;
  assign shutdown_done = state == PW_DONE;

  // Exit windows for the refresh units' assertions, counted apart from the exit hold. The count
  // is in slots from slot 1 of the exit's cycle, the later of the two slots it can take, and
  // synthesis removes it with the assertions.
  logic [EXIT_WIDTH-1:0] exit_slots;
  logic                  exit_by_srx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_slots  <= EXIT_WIDTH'(1) << LONG_TIMING_WIDTH;
      exit_by_srx <= 1'b0;
    end else if (issued && req_cmd inside {ROW_PDX, ROW_SRX}) begin
      exit_slots  <= EXIT_WIDTH'(1);
      exit_by_srx <= req_cmd == ROW_SRX;
    end else if (!exit_slots[LONG_TIMING_WIDTH]) begin
      exit_slots <= exit_slots + EXIT_WIDTH'(2);
    end
  end

  // A debt that rises after the PDX's window becomes positive once tXP has passed in both slots.
  assign xs_window = exit_by_srx && exit_slots < EXIT_WIDTH'(txs);
  assign pd_window = (state == PW_PDE && issued) || state inside {PW_POWER_DOWN, PW_PDX} ||
      (!exit_by_srx && exit_slots + EXIT_WIDTH'(2) < EXIT_WIDTH'(txp));

`ifndef SYNTHESIS
  entry_without_refresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_cmd inside {ROW_PDE, ROW_SRE} |-> !units_busy);

  block_follows_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_all == (state inside {PW_CLOSE_SETTLE, PW_PREA0, PW_PREA1, PW_FLUSH, PW_SRE, PW_DONE}));

  done_is_final :
  assert property (@(posedge clk) disable iff (!rst_n) state == PW_DONE |=> state == PW_DONE);

  no_command_when_done :
  assert property (@(posedge clk) disable iff (!rst_n) state == PW_DONE |-> !req_valid);

  no_refresh_in_self_refresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      state inside {PW_SRE, PW_SELF_REF, PW_SRX, PW_SRX_HOLD} |-> !units_busy);
`endif

  // This check stands outside the simulation-only block and is written as an immediate assertion
  // behind a flop, so that the refresh proof reads it as well. No simulation holds the channel idle
  // long enough to saturate the count. Synthesis removes the flop, which drives no output.
  logic idle_top_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_top_q <= 1'b0;
    end else begin
      idle_top_q <= idle_count == '1 && all_idle && init_done;
    end
  end

  // verilator lint_off SYNCASYNCNET
  // sampled on the clock, so that the random state before the first reset is never checked
  always @(posedge clk) begin
    idle_count_holds_at_top : assert (!(rst_n && idle_top_q) || idle_count == '1);
  end
  // verilator lint_on SYNCASYNCNET

endmodule
