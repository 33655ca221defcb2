// The reference reads its state records, the issue slots and rcfg only in part.
// verilator lint_off UNUSEDSIGNAL
module thb_timing_ref
  import thb_pkg::*;
#(
    parameter thb_cfg_t    CFG   = THB_CFG_DEFAULT,
    parameter int unsigned WIDTH = LONG_TIMING_WIDTH + 1
) (
    input logic clk,
    input logic rst_n,
    input thb_rcfg_t rcfg,
    input thb_row_cand_t [NUM_ROW_CAND-1:0] row_cand,
    input thb_col_cand_t [NUM_COL_CAND-1:0] col_cand,
    input thb_row_slot_t [NUM_SLOTS-1:0] issue_row,
    input thb_col_slot_t [NUM_SLOTS-1:0] issue_col,
    output logic [NUM_SLOTS-1:0] row_legal,
    output logic [NUM_SLOTS-1:0] col_legal,
    output logic [NUM_SLOTS-1:0] faw_legal,
    output logic [NUM_ROW_CAND-1:0][NUM_SLOTS-1:0] row_cand_legal,
    output logic [NUM_COL_CAND-1:0][NUM_SLOTS-1:0] col_cand_legal,
    output logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0] open,
    output logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][CFG.ROW_WIDTH-1:0] row,
    output logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][WIDTH-1:0] bank_rc_wait,
    output logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][WIDTH-1:0] bank_rp_wait,
    output logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][WIDTH-1:0] bank_rfcsb_wait,
    output logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][WIDTH-1:0] bank_ras_wait,
    output logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][WIDTH-1:0] bank_column_pre_wait,
    output logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][WIDTH-1:0] bank_rcd_wait,
    output logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][WIDTH-1:0] bank_act_spacing_wait,
    output logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][WIDTH-1:0] bank_refsb_spacing_wait,
    output logic [NUM_PC-1:0][WIDTH-1:0] pc_faw_wait,
    output logic [NUM_PC-1:0][WIDTH-1:0] pc_read_wait,
    output logic [NUM_PC-1:0][WIDTH-1:0] pc_write_wait,
    output logic [NUM_PC-1:0][WIDTH-1:0] pc_ref_wait,
    output logic [WIDTH-1:0] power_wait,
    output logic [WIDTH-1:0] mode_wait,
    output logic [WIDTH-1:0] entry_wait,
    output thb_power_e power
);

  localparam int unsigned NB = CFG.NUM_BANKS;
  localparam int unsigned RW = CFG.ROW_WIDTH;
  localparam int unsigned WINDOW_ACTS = 4;

  typedef logic [STAMP_WIDTH-1:0] stamp_t;

  // earliest absolute slot that each rule allows
  typedef struct packed {
    logic                     open;
    logic [MAX_ROW_WIDTH-1:0] row;
    stamp_t                   rc;
    stamp_t                   rp;
    stamp_t                   rfcsb;
    stamp_t                   ras;
    stamp_t                   column_pre;
    stamp_t                   rcd;
    stamp_t                   act_spacing;
    stamp_t                   refsb_spacing;
  } bank_state_t;

  typedef struct packed {
    bank_state_t [NB-1:0]     bank;
    stamp_t                   read;
    stamp_t                   write;
    stamp_t                   busy;
    stamp_t [WINDOW_ACTS-1:0] window;
  } pc_state_t;

  typedef struct packed {
    pc_state_t [NUM_PC-1:0] pc;
    stamp_t                 busy;
    stamp_t                 mode;
    stamp_t                 exit;
    stamp_t                 entry;
    stamp_t                 row_free;
    thb_power_e             power;
  } state_t;

  thb_timing_t tm;
  state_t      state;
  state_t      state_next;
  stamp_t      now;

  assign tm = rcfg.timing;

  function automatic stamp_t later(input stamp_t a, input stamp_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic stamp_t plus(input stamp_t t, input int unsigned delay);
    return t + stamp_t'(delay);
  endfunction

  function automatic logic [WIDTH-1:0] left(input stamp_t earliest);
    return (earliest > now) ? WIDTH'(earliest - now) : '0;
  endfunction

  function automatic logic bank_valid(input logic [MAX_BANK_WIDTH-1:0] bank);
    return 32'(bank) < NB;
  endfunction

  // every bank closed and past tRP, and past tRFCSB when asked
  function automatic logic pc_closed(input state_t st, input logic pc, input logic refreshed,
                                     input stamp_t t);
    logic result;
    result = 1'b1;
    for (int b = 0; b < NB; b++) begin
      result = result && !st.pc[pc].bank[b].open && (st.pc[pc].bank[b].rp <= t)
             && (!refreshed || (st.pc[pc].bank[b].rfcsb <= t));
    end
    return result;
  endfunction

  function automatic logic row_check(input state_t st, input thb_row_cmd_e cmd, input logic pc,
                                     input logic [MAX_BANK_WIDTH-1:0] bank, input stamp_t t);
    bank_state_t bs;
    logic        base;
    logic        here;
    logic        result;
    bs     = bank_valid(bank) ? st.pc[pc].bank[bank] : '0;
    base   = (st.power == PWR_ACTIVE) && (st.busy <= t) && (st.mode <= t) && (st.row_free <= t);
    here   = base && (st.pc[pc].busy <= t);
    result = 1'b0;
    case (cmd)
      ROW_ACT:
      result = here && bank_valid(bank) && !bs.open && (bs.rc <= t) && (bs.rp <= t) &&
          (bs.rfcsb <= t) && (bs.act_spacing <= t) && (st.pc[pc].window[WINDOW_ACTS-1] <= t);
      ROW_PRE: result = here && bank_valid(bank) && (bs.ras <= t) && (bs.column_pre <= t);
      ROW_PREA: begin
        result = here;
        for (int b = 0; b < NB; b++) begin
          result = result && (st.pc[pc].bank[b].ras <= t) && (st.pc[pc].bank[b].column_pre <= t);
        end
      end
      ROW_REFSB:
      result = here && bank_valid(bank) && !bs.open && (bs.rp <= t) && (bs.rfcsb <= t) &&
          (bs.refsb_spacing <= t);
      ROW_REF: result = here && pc_closed(st, pc, 1'b1, t);
      ROW_PDE: result = base && (st.entry <= t);
      ROW_SRE:
      result = base && (st.entry <= t) && (st.pc[0].busy <= t) && (st.pc[1].busy <= t) &&
          pc_closed(st, 1'b0, 1'b1, t) && pc_closed(st, 1'b1, 1'b1, t);
      ROW_PDX:
      result = (st.power == PWR_POWER_DOWN) && (st.exit <= t) && (st.busy <= t) && (st.mode <= t) && (st.row_free <= t);
      ROW_SRX:
      result = (st.power == PWR_SELF_REF) && (st.exit <= t) && (st.busy <= t) && (st.mode <= t) && (st.row_free <= t);
      default: result = 1'b0;
    endcase
    return result;
  endfunction

  // check_row is clear for an issued slot, which carries no row
  function automatic logic col_check(input state_t st, input thb_col_cmd_e cmd, input logic pc,
                                     input logic [MAX_BANK_WIDTH-1:0] bank,
                                     input logic [MAX_ROW_WIDTH-1:0] cmd_row, input logic check_row,
                                     input stamp_t t);
    bank_state_t bs;
    logic        base;
    logic        result;
    bs = bank_valid(bank) ? st.pc[pc].bank[bank] : '0;
    base = (st.power == PWR_ACTIVE) && (st.busy <= t) && (st.mode <= t) && (st.pc[pc].busy <= t) && bank_valid(
        bank) && bs.open && (!check_row || (bs.row[RW-1:0] == cmd_row[RW-1:0])) && (bs.rcd <= t);
    case (cmd)
      COL_RD, COL_RDA: result = base && (st.pc[pc].read <= t);
      COL_WR, COL_WRA: result = base && (st.pc[pc].write <= t);
      COL_MRS:
      result = (st.power == PWR_ACTIVE) && (st.busy <= t) && (st.mode <= t) &&
          pc_closed(st, 1'b0, 1'b0, t) && pc_closed(st, 1'b1, 1'b0, t);
      default: result = 1'b0;
    endcase
    return result;
  endfunction

  function automatic state_t row_apply(input state_t st, input thb_row_slot_t slot,
                                       input stamp_t t);
    state_t result;
    logic   pc;
    result = st;
    pc     = slot.pc;
    case (slot.cmd)
      ROW_ACT: begin
        for (int b = 0; b < NB; b++) begin
          if (MAX_BANK_WIDTH'(b) == slot.bank) begin
            result.pc[pc].bank[b].open = 1'b1;
            result.pc[pc].bank[b].row  = slot.row;
            result.pc[pc].bank[b].rc   = plus(t, 32'(tm.trc));
            result.pc[pc].bank[b].ras  = plus(t, 32'(tm.tras));
            result.pc[pc].bank[b].rcd  = plus(t, 32'(tm.trcd));
          end else begin
            result.pc[pc].bank[b].act_spacing =
                later(st.pc[pc].bank[b].act_spacing, plus(t, 32'(tm.trrd)));
            result.pc[pc].bank[b].refsb_spacing =
                later(st.pc[pc].bank[b].refsb_spacing, plus(t, 32'(tm.trrefd)));
          end
        end
        result.pc[pc].window = {st.pc[pc].window[WINDOW_ACTS-2:0], plus(t, 32'(tm.tfaw))};
        result.row_free      = plus(t, NUM_SLOTS);
      end
      ROW_PRE, ROW_PREA: begin
        for (int b = 0; b < NB; b++) begin
          if (((slot.cmd == ROW_PREA) || (MAX_BANK_WIDTH'(b) == slot.bank))
              && st.pc[pc].bank[b].open) begin
            result.pc[pc].bank[b].open = 1'b0;
            result.pc[pc].bank[b].rp   = later(st.pc[pc].bank[b].rp, plus(t, 32'(tm.trp)));
          end
        end
      end
      ROW_REFSB: begin
        for (int b = 0; b < NB; b++) begin
          if (MAX_BANK_WIDTH'(b) == slot.bank) begin
            result.pc[pc].bank[b].rfcsb = later(st.pc[pc].bank[b].rfcsb, plus(t, 32'(tm.trfcsb)));
          end else begin
            result.pc[pc].bank[b].act_spacing =
                later(st.pc[pc].bank[b].act_spacing, plus(t, 32'(tm.trrefd)));
            result.pc[pc].bank[b].refsb_spacing =
                later(st.pc[pc].bank[b].refsb_spacing, plus(t, 32'(tm.trrefd)));
          end
        end
      end
      ROW_REF: result.pc[pc].busy = later(st.pc[pc].busy, plus(t, 32'(tm.trfc)));
      ROW_PDE: begin
        result.power = PWR_POWER_DOWN;
        result.exit  = plus(t, 32'(tm.tcke));
      end
      ROW_SRE: begin
        result.power = PWR_SELF_REF;
        result.exit  = plus(t, 32'(tm.tcke));
      end
      ROW_PDX: begin
        result.power = PWR_ACTIVE;
        result.busy  = later(st.busy, plus(t, 32'(tm.txp)));
      end
      ROW_SRX: begin
        result.power = PWR_ACTIVE;
        result.busy  = later(st.busy, plus(t, 32'(tm.txs)));
      end
      default: ;
    endcase
    return result;
  endfunction

  function automatic state_t col_apply(input state_t st, input thb_col_slot_t slot,
                                       input stamp_t t);
    state_t      result;
    logic        pc;
    bank_state_t bs;
    stamp_t      recovery;
    stamp_t      precharge;
    result   = st;
    pc       = slot.pc;
    bs       = bank_valid(slot.bank) ? st.pc[pc].bank[slot.bank] : '0;
    recovery = plus(t, 32'(tm.wl) + NUM_SLOTS + 32'(tm.twr));
    case (slot.cmd)
      COL_RD, COL_RDA: begin
        result.pc[pc].read = later(st.pc[pc].read, plus(t, 32'(tm.tccd)));
        result.pc[pc].write =
            later(later(st.pc[pc].write, plus(t, 32'(tm.tccd))), plus(t, 32'(tm.trtw)));
        result.entry = later(st.entry, plus(t, 32'(tm.rl) + NUM_SLOTS));
        if (slot.cmd == COL_RD) begin
          bs.column_pre = later(bs.column_pre, plus(t, 32'(tm.trtp)));
        end else begin
          precharge = later(later(plus(t, 32'(tm.trtp)), bs.ras), bs.column_pre);
          bs.open   = 1'b0;
          bs.rp     = later(bs.rp, plus(precharge, 32'(tm.trp)));
        end
      end
      COL_WR, COL_WRA: begin
        result.pc[pc].write = later(st.pc[pc].write, plus(t, 32'(tm.tccd)));
        result.pc[pc].read = later(
            later(
                st.pc[pc].read, plus(t, 32'(tm.tccd))
            ),
            plus(
                t, 32'(tm.wl) + NUM_SLOTS + 32'(tm.twtr))
        );
        result.entry = later(st.entry, recovery);
        if (slot.cmd == COL_WR) begin
          bs.column_pre = later(bs.column_pre, recovery);
        end else begin
          precharge = later(later(recovery, bs.ras), bs.column_pre);
          bs.open   = 1'b0;
          bs.rp     = later(bs.rp, plus(precharge, 32'(tm.trp)));
        end
      end
      COL_MRS: result.mode = later(st.mode, plus(t, 32'(tm.tmrd)));
      default: ;
    endcase
    if (bank_valid(slot.bank) && (slot.cmd != COL_MRS)) begin
      result.pc[pc].bank[slot.bank] = bs;
    end
    return result;
  endfunction

  // both slots in order, so commands of one cycle see each other
  always_comb begin
    state_t middle;
    state_t after_row;
    stamp_t t;
    middle = state;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      t = now + stamp_t'(s);
      row_legal[s] = row_check(middle, issue_row[s].cmd, issue_row[s].pc, issue_row[s].bank, t);
      faw_legal[s] = middle.pc[issue_row[s].pc].window[WINDOW_ACTS-1] <= t;
      after_row = row_apply(middle, issue_row[s], t);
      col_legal[s] =
          col_check(after_row, issue_col[s].cmd, issue_col[s].pc, issue_col[s].bank, '0, 1'b0, t);
      middle = col_apply(after_row, issue_col[s], t);
    end
    state_next = middle;
  end

  // every candidate alone in each slot
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int i = 0; i < NUM_ROW_CAND; i++) begin
        row_cand_legal[i][s] = row_cand[i].valid &&
            row_check(state, row_cand[i].cmd, row_cand[i].pc, row_cand[i].bank, now + stamp_t'(s));
      end
      for (int j = 0; j < NUM_COL_CAND; j++) begin
        col_cand_legal[j][s] = col_cand[j].valid && col_check(
          state,
          col_cand[j].cmd,
          col_cand[j].pc,
          col_cand[j].bank,
          col_cand[j].row,
          1'b1,
          now + stamp_t'(s)
        );
      end
    end
  end

  // nothing is legal in the first two cycles after reset
  function automatic state_t reset_state();
    state_t result;
    result      = state_t'(0);
    result.mode = stamp_t'(2 * NUM_SLOTS);
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= reset_state();
      now   <= '0;
    end else begin
      state <= state_next;
      now   <= now + stamp_t'(NUM_SLOTS);
    end
  end

  // remaining waits, for comparison with the engine
  always_comb begin
    for (int p = 0; p < NUM_PC; p++) begin
      for (int b = 0; b < NB; b++) begin
        open[p][b]                    = state.pc[p].bank[b].open;
        row[p][b]                     = state.pc[p].bank[b].row[RW-1:0];
        bank_rc_wait[p][b]            = left(state.pc[p].bank[b].rc);
        bank_rp_wait[p][b]            = left(state.pc[p].bank[b].rp);
        bank_rfcsb_wait[p][b]         = left(state.pc[p].bank[b].rfcsb);
        bank_ras_wait[p][b]           = left(state.pc[p].bank[b].ras);
        bank_column_pre_wait[p][b]    = left(state.pc[p].bank[b].column_pre);
        bank_rcd_wait[p][b]           = left(state.pc[p].bank[b].rcd);
        bank_act_spacing_wait[p][b]   = left(state.pc[p].bank[b].act_spacing);
        bank_refsb_spacing_wait[p][b] = left(state.pc[p].bank[b].refsb_spacing);
      end
      pc_faw_wait[p]   = left(state.pc[p].window[WINDOW_ACTS-1]);
      pc_read_wait[p]  = left(state.pc[p].read);
      pc_write_wait[p] = left(state.pc[p].write);
      pc_ref_wait[p]   = left(state.pc[p].busy);
    end
    power_wait = left(later(state.busy, state.exit));
    mode_wait  = left(state.mode);
    entry_wait = left(state.entry);
    power      = state.power;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
