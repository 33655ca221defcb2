module thb_timing_monitor
  import thb_pkg::*;
#(
    parameter int unsigned NB        = 4,
    parameter int unsigned RW        = 14,
    parameter int unsigned AGE_WIDTH = 7,
    parameter int          AGE_NEVER = 40
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input thb_timing_t                                              timing,
    input thb_row_slot_t [NUM_SLOTS-1:0]                            issue_row,
    input thb_col_slot_t [NUM_SLOTS-1:0]                            issue_col,
    input logic          [NUM_SLOTS-1:0][MAX_ROW_WIDTH-1:0]         issue_col_row,
    input logic          [   NUM_PC-1:0][           NB-1:0]         bank_open,
    input logic          [   NUM_PC-1:0][           NB-1:0][RW-1:0] bank_row,
    input thb_power_e                                               power
);

  localparam int unsigned WINDOW_ACTS = 4;

  // Ages are slot distances from the last command of a kind to the slot being checked. A negative
  // age is an auto-precharge that has not taken effect yet. Ages stop at AGE_NEVER, which must be
  // above every timing the registers can hold.

  typedef logic signed [AGE_WIDTH-1:0] age_t;

  typedef struct packed {
    logic          open;
    logic [RW-1:0] row;
    age_t          act;
    age_t          pre;
    age_t          rd;
    age_t          wr;
    age_t          refsb;
  } bank_t;

  typedef struct packed {
    bank_t [NB-1:0]         bank;
    age_t                   column;
    age_t                   rd;
    age_t                   wr;
    age_t                   refresh;
    age_t [WINDOW_ACTS-1:0] window;
  } pc_t;

  typedef struct packed {
    pc_t [NUM_PC-1:0] pc;
    age_t             act;
    age_t             rd;
    age_t             wr;
    age_t             mrs;
    age_t             pde;
    age_t             pdx;
    age_t             sre;
    age_t             srx;
    thb_power_e       power;
  } monitor_t;

  // one flag per rule of the command timing table
  typedef struct packed {
    logic state;
    logic bank_range;
    logic open_row;
    logic row_bus;
    logic trc;
    logic trrd;
    logic tfaw;
    logic trcd;
    logic tras;
    logic trrefd;
    logic trp;
    logic tccd;
    logic trtw;
    logic twtr;
    logic trtp;
    logic twr;
    logic read_entry;
    logic trfc;
    logic trfcsb;
    logic tmrd;
    logic tcke;
    logic txp;
    logic txs;
  } rules_t;

  // monitor, written from the command timing table
  // The rule functions take whole state records and timing sets and read only part of them.
  // verilator lint_off UNUSEDSIGNAL
  function automatic age_t older(input age_t age);
    return (age >= age_t'(AGE_NEVER)) ? age_t'(AGE_NEVER) : age + age_t'(1);
  endfunction

  function automatic logic early(input age_t age, input age_t limit);
    return age < limit;
  endfunction

  function automatic monitor_t monitor_reset();
    monitor_t state;
    state = '0;
    for (int p = 0; p < NUM_PC; p++) begin
      for (int b = 0; b < NB; b++) begin
        state.pc[p].bank[b].act   = age_t'(AGE_NEVER);
        state.pc[p].bank[b].pre   = age_t'(AGE_NEVER);
        state.pc[p].bank[b].rd    = age_t'(AGE_NEVER);
        state.pc[p].bank[b].wr    = age_t'(AGE_NEVER);
        state.pc[p].bank[b].refsb = age_t'(AGE_NEVER);
      end
      state.pc[p].column  = age_t'(AGE_NEVER);
      state.pc[p].rd      = age_t'(AGE_NEVER);
      state.pc[p].wr      = age_t'(AGE_NEVER);
      state.pc[p].refresh = age_t'(AGE_NEVER);
      for (int k = 0; k < WINDOW_ACTS; k++) begin
        state.pc[p].window[k] = age_t'(AGE_NEVER);
      end
    end
    state.act   = age_t'(AGE_NEVER);
    state.rd    = age_t'(AGE_NEVER);
    state.wr    = age_t'(AGE_NEVER);
    state.mrs   = age_t'(AGE_NEVER);
    state.pde   = age_t'(AGE_NEVER);
    state.pdx   = age_t'(AGE_NEVER);
    state.sre   = age_t'(AGE_NEVER);
    state.srx   = age_t'(AGE_NEVER);
    state.power = PWR_ACTIVE;
    return state;
  endfunction

  function automatic monitor_t monitor_step(input monitor_t state);
    monitor_t result;
    result = state;
    for (int p = 0; p < NUM_PC; p++) begin
      for (int b = 0; b < NB; b++) begin
        result.pc[p].bank[b].act   = older(state.pc[p].bank[b].act);
        result.pc[p].bank[b].pre   = older(state.pc[p].bank[b].pre);
        result.pc[p].bank[b].rd    = older(state.pc[p].bank[b].rd);
        result.pc[p].bank[b].wr    = older(state.pc[p].bank[b].wr);
        result.pc[p].bank[b].refsb = older(state.pc[p].bank[b].refsb);
      end
      result.pc[p].column  = older(state.pc[p].column);
      result.pc[p].rd      = older(state.pc[p].rd);
      result.pc[p].wr      = older(state.pc[p].wr);
      result.pc[p].refresh = older(state.pc[p].refresh);
      for (int k = 0; k < WINDOW_ACTS; k++) begin
        result.pc[p].window[k] = older(state.pc[p].window[k]);
      end
    end
    result.act = older(state.act);
    result.rd  = older(state.rd);
    result.wr  = older(state.wr);
    result.mrs = older(state.mrs);
    result.pde = older(state.pde);
    result.pdx = older(state.pdx);
    result.sre = older(state.sre);
    result.srx = older(state.srx);
    return result;
  endfunction

  // rules that hold before any command
  function automatic rules_t channel_rules(input monitor_t state, input thb_timing_t tm);
    rules_t hits;
    hits      = '0;
    hits.tmrd = early(state.mrs, age_t'(tm.tmrd));
    hits.txp  = early(state.pdx, age_t'(tm.txp));
    hits.txs  = early(state.srx, age_t'(tm.txs));
    return hits;
  endfunction

  // a precharge that finds the bank open is checked against tRAS, tRTP and write recovery
  function automatic rules_t precharge_rules(input bank_t bank, input thb_timing_t tm);
    rules_t hits;
    hits = '0;
    if (bank.open) begin
      hits.tras = early(bank.act, age_t'(tm.tras));
      hits.trtp = early(bank.rd, age_t'(tm.trtp));
      hits.twr  = early(bank.wr, age_t'(tm.wl) + age_t'(2) + age_t'(tm.twr));
    end
    return hits;
  endfunction

  function automatic rules_t row_rules(input monitor_t state, input thb_row_slot_t command,
                                       input thb_timing_t tm);
    rules_t hits;
    logic   p;
    int     b;
    logic   in_range;
    hits     = channel_rules(state, tm);
    p        = command.pc;
    b        = int'(command.bank);
    in_range = b < NB;
    if (command.cmd == ROW_NOP) begin
      return '0;
    end
    hits.row_bus = early(state.act, age_t'(2));

    // power state
    case (state.power)
      PWR_POWER_DOWN: hits.state = command.cmd != ROW_PDX;
      PWR_SELF_REF:   hits.state = command.cmd != ROW_SRX;
      default:        hits.state = command.cmd inside {ROW_PDX, ROW_SRX};
    endcase

    // tRFC covers every command of the pseudo-channel
    if (command.cmd inside {ROW_ACT, ROW_PRE, ROW_PREA, ROW_REFSB, ROW_REF}) begin
      hits.trfc = early(state.pc[p].refresh, age_t'(tm.trfc));
    end

    case (command.cmd)
      ROW_ACT: begin
        hits.bank_range = !in_range;
        if (in_range) begin
          hits.state  = hits.state || state.pc[p].bank[b].open;
          hits.trc    = early(state.pc[p].bank[b].act, age_t'(tm.trc));
          hits.trp    = early(state.pc[p].bank[b].pre, age_t'(tm.trp));
          hits.trfcsb = early(state.pc[p].bank[b].refsb, age_t'(tm.trfcsb));
          for (int other = 0; other < NB; other++) begin
            if (other != b) begin
              hits.trrd   = hits.trrd || early(state.pc[p].bank[other].act, age_t'(tm.trrd));
              hits.trrefd = hits.trrefd || early(state.pc[p].bank[other].refsb, age_t'(tm.trrefd));
            end
          end
          hits.tfaw = early(state.pc[p].window[WINDOW_ACTS-1], age_t'(tm.tfaw));
        end
      end
      ROW_PRE: begin
        hits.bank_range = !in_range;
        if (in_range) begin
          hits = hits | precharge_rules(state.pc[p].bank[b], tm);
        end
      end
      ROW_PREA: begin
        for (int bank = 0; bank < NB; bank++) begin
          hits = hits | precharge_rules(state.pc[p].bank[bank], tm);
        end
      end
      ROW_REFSB: begin
        hits.bank_range = !in_range;
        if (in_range) begin
          hits.state  = hits.state || state.pc[p].bank[b].open;
          hits.trp    = early(state.pc[p].bank[b].pre, age_t'(tm.trp));
          hits.trfcsb = early(state.pc[p].bank[b].refsb, age_t'(tm.trfcsb));
          for (int other = 0; other < NB; other++) begin
            if (other != b) begin
              hits.trrefd = hits.trrefd || early(state.pc[p].bank[other].act, age_t'(tm.trrefd)) ||
                  early(state.pc[p].bank[other].refsb, age_t'(tm.trrefd));
            end
          end
        end
      end
      ROW_REF: begin
        for (int bank = 0; bank < NB; bank++) begin
          hits.state  = hits.state || state.pc[p].bank[bank].open;
          hits.trp    = hits.trp || early(state.pc[p].bank[bank].pre, age_t'(tm.trp));
          hits.trfcsb = hits.trfcsb || early(state.pc[p].bank[bank].refsb, age_t'(tm.trfcsb));
        end
      end
      ROW_PDE, ROW_SRE: begin
        hits.read_entry = early(state.rd, age_t'(tm.rl) + age_t'(2));
        hits.twr        = early(state.wr, age_t'(tm.wl) + age_t'(2) + age_t'(tm.twr));
        if (command.cmd == ROW_SRE) begin
          for (int pc = 0; pc < NUM_PC; pc++) begin
            hits.trfc = hits.trfc || early(state.pc[pc].refresh, age_t'(tm.trfc));
            for (int bank = 0; bank < NB; bank++) begin
              hits.state  = hits.state || state.pc[pc].bank[bank].open;
              hits.trp    = hits.trp || early(state.pc[pc].bank[bank].pre, age_t'(tm.trp));
              hits.trfcsb = hits.trfcsb || early(state.pc[pc].bank[bank].refsb, age_t'(tm.trfcsb));
            end
          end
        end
      end
      ROW_PDX: hits.tcke = early(state.pde, age_t'(tm.tcke));
      ROW_SRX: hits.tcke = early(state.sre, age_t'(tm.tcke));
      default: hits.state = 1'b1;
    endcase
    return hits;
  endfunction

  function automatic monitor_t row_apply(input monitor_t state, input thb_row_slot_t command);
    monitor_t result;
    logic     p;
    int       b;
    result = state;
    p      = command.pc;
    b      = int'(command.bank);
    case (command.cmd)
      ROW_ACT: begin
        if (b < NB) begin
          result.pc[p].bank[b].open = 1'b1;
          result.pc[p].bank[b].row  = command.row[RW-1:0];
          result.pc[p].bank[b].act  = '0;
        end
        result.act = '0;
        result.pc[p].window = {state.pc[p].window[WINDOW_ACTS-2:0], age_t'(0)};
      end
      ROW_PRE: begin
        if ((b < NB) && state.pc[p].bank[b].open) begin
          result.pc[p].bank[b].open = 1'b0;
          result.pc[p].bank[b].pre  = '0;
        end
      end
      ROW_PREA: begin
        for (int bank = 0; bank < NB; bank++) begin
          if (state.pc[p].bank[bank].open) begin
            result.pc[p].bank[bank].open = 1'b0;
            result.pc[p].bank[bank].pre  = '0;
          end
        end
      end
      ROW_REFSB: begin
        if (b < NB) begin
          result.pc[p].bank[b].refsb = '0;
        end
      end
      ROW_REF: result.pc[p].refresh = '0;
      ROW_PDE: begin
        result.power = PWR_POWER_DOWN;
        result.pde   = '0;
      end
      ROW_PDX: begin
        result.power = PWR_ACTIVE;
        result.pdx   = '0;
      end
      ROW_SRE: begin
        result.power = PWR_SELF_REF;
        result.sre   = '0;
      end
      ROW_SRX: begin
        result.power = PWR_ACTIVE;
        result.srx   = '0;
      end
      default: ;
    endcase
    return result;
  endfunction

  function automatic rules_t col_rules(input monitor_t state, input thb_col_slot_t command,
                                       input logic [MAX_ROW_WIDTH-1:0] row, input thb_timing_t tm);
    rules_t hits;
    logic   p;
    int     b;
    logic   in_range;
    hits     = channel_rules(state, tm);
    p        = command.pc;
    b        = int'(command.bank);
    in_range = b < NB;
    if (command.cmd == COL_NOP) begin
      return '0;
    end
    hits.state = state.power != PWR_ACTIVE;

    case (command.cmd)
      COL_RD, COL_RDA, COL_WR, COL_WRA: begin
        hits.bank_range = !in_range;
        hits.trfc       = early(state.pc[p].refresh, age_t'(tm.trfc));
        hits.tccd       = early(state.pc[p].column, age_t'(tm.tccd));
        if (command.cmd inside {COL_RD, COL_RDA}) begin
          hits.twtr = early(state.pc[p].wr, age_t'(tm.wl) + age_t'(2) + age_t'(tm.twtr));
        end else begin
          hits.trtw = early(state.pc[p].rd, age_t'(tm.trtw));
        end
        if (in_range) begin
          hits.state    = hits.state || !state.pc[p].bank[b].open;
          hits.open_row = state.pc[p].bank[b].row != row[RW-1:0];
          hits.trcd     = early(state.pc[p].bank[b].act, age_t'(tm.trcd));
        end
      end
      COL_MRS: begin
        for (int pc = 0; pc < NUM_PC; pc++) begin
          for (int bank = 0; bank < NB; bank++) begin
            hits.state = hits.state || state.pc[pc].bank[bank].open;
            hits.trp   = hits.trp || early(state.pc[pc].bank[bank].pre, age_t'(tm.trp));
          end
        end
      end
      default: hits.state = 1'b1;
    endcase
    return hits;
  endfunction

  // an auto-precharge lands where an explicit PRE would first be legal, so its age starts negative
  function automatic age_t auto_precharge(input bank_t bank, input age_t recovery,
                                          input thb_timing_t tm);
    age_t wait_slots;
    wait_slots = recovery;
    if (age_t'(tm.tras) - bank.act > wait_slots) begin
      wait_slots = age_t'(tm.tras) - bank.act;
    end
    if (age_t'(tm.trtp) - bank.rd > wait_slots) begin
      wait_slots = age_t'(tm.trtp) - bank.rd;
    end
    if (age_t'(tm.wl) + age_t'(2) + age_t'(tm.twr) - bank.wr > wait_slots) begin
      wait_slots = age_t'(tm.wl) + age_t'(2) + age_t'(tm.twr) - bank.wr;
    end
    return -wait_slots;
  endfunction

  function automatic monitor_t col_apply(input monitor_t state, input thb_col_slot_t command,
                                         input thb_timing_t tm);
    monitor_t result;
    logic     p;
    int       b;
    result = state;
    p      = command.pc;
    b      = int'(command.bank);
    case (command.cmd)
      COL_RD, COL_RDA: begin
        result.pc[p].column = '0;
        result.pc[p].rd     = '0;
        result.rd           = '0;
        if (b < NB) begin
          if (command.cmd == COL_RD) begin
            result.pc[p].bank[b].rd = '0;
          end else begin
            result.pc[p].bank[b].open = 1'b0;
            result.pc[p].bank[b].pre  = auto_precharge(state.pc[p].bank[b], age_t'(tm.trtp), tm);
          end
        end
      end
      COL_WR, COL_WRA: begin
        result.pc[p].column = '0;
        result.pc[p].wr     = '0;
        result.wr           = '0;
        if (b < NB) begin
          if (command.cmd == COL_WR) begin
            result.pc[p].bank[b].wr = '0;
          end else begin
            result.pc[p].bank[b].open = 1'b0;
            result.pc[p].bank[b].pre =
                auto_precharge(state.pc[p].bank[b], age_t'(tm.wl) + age_t'(2) + age_t'(tm.twr), tm);
          end
        end
      end
      COL_MRS: result.mrs = '0;
      default: ;
    endcase
    return result;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Each slot is checked with the row command first and again with the column command first, so
  // a pair in one slot fails if any rule relates it in either order.
  monitor_t monitor;
  monitor_t monitor_next;
  rules_t [NUM_SLOTS-1:0] hits;

  always_comb begin
    monitor_t current;
    monitor_t row_first;
    monitor_t col_first;
    rules_t   row_first_hits;
    rules_t   col_first_hits;
    current = monitor;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      row_first_hits = row_rules(current, issue_row[s], timing);
      row_first = row_apply(current, issue_row[s]);
      row_first_hits = row_first_hits |
          col_rules(row_first, issue_col[s], issue_col_row[s], timing);
      row_first = col_apply(row_first, issue_col[s], timing);

      col_first_hits = col_rules(current, issue_col[s], issue_col_row[s], timing);
      col_first = col_apply(current, issue_col[s], timing);
      col_first_hits = col_first_hits | row_rules(col_first, issue_row[s], timing);

      hits[s] = row_first_hits | col_first_hits;
      current = monitor_step(row_first);
    end
    monitor_next = current;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      monitor <= monitor_reset();
    end else begin
      monitor <= monitor_next;
    end
  end

  // checks
  rules_t all_hits;

  assign all_hits = rst_n ? (hits[0] | hits[1]) : '0;

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      check_state : assert (!all_hits.state);
      check_bank_range : assert (!all_hits.bank_range);
      check_open_row : assert (!all_hits.open_row);
      check_row_bus : assert (!all_hits.row_bus);
      check_trc : assert (!all_hits.trc);
      check_trrd : assert (!all_hits.trrd);
      check_tfaw : assert (!all_hits.tfaw);
      check_trcd : assert (!all_hits.trcd);
      check_tras : assert (!all_hits.tras);
      check_trrefd : assert (!all_hits.trrefd);
      check_trp : assert (!all_hits.trp);
      check_tccd : assert (!all_hits.tccd);
      check_trtw : assert (!all_hits.trtw);
      check_twtr : assert (!all_hits.twtr);
      check_trtp : assert (!all_hits.trtp);
      check_twr : assert (!all_hits.twr);
      check_read_entry : assert (!all_hits.read_entry);
      check_trfc : assert (!all_hits.trfc);
      check_trfcsb : assert (!all_hits.trfcsb);
      check_tmrd : assert (!all_hits.tmrd);
      check_tcke : assert (!all_hits.tcke);
      check_txp : assert (!all_hits.txp);
      check_txs : assert (!all_hits.txs);
    end
  end
`endif

  // The engine's bank state must follow the table's. Checked in every cycle so that induction
  // cannot start from a state on which the two disagree.
  logic [NUM_PC-1:0][NB-1:0] table_open;
  logic                      row_mismatch;

  always_comb begin
    row_mismatch = 1'b0;
    for (int p = 0; p < NUM_PC; p++) begin
      for (int b = 0; b < NB; b++) begin
        table_open[p][b] = monitor.pc[p].bank[b].open;
        row_mismatch = row_mismatch
                     || (bank_open[p][b] && (bank_row[p][b] != monitor.pc[p].bank[b].row));
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      check_bank_open : assert (bank_open == table_open);
      check_bank_row : assert (!row_mismatch);
      check_power : assert (power == monitor.power);
    end
  end
`endif

  // Ages stay between 0 and AGE_NEVER, and a precharge age goes negative by at most the longest
  // auto-precharge wait. Checked so that induction does not start from a stray age.
  logic ages_in_range;

  always_comb begin
    age_t pre_floor;
    pre_floor = age_t'(timing.tras);
    if (age_t'(timing.trtp) > pre_floor) pre_floor = age_t'(timing.trtp);
    if (age_t'(timing.wl) + age_t'(2) + age_t'(timing.twr) > pre_floor) begin
      pre_floor = age_t'(timing.wl) + age_t'(2) + age_t'(timing.twr);
    end
    pre_floor = -pre_floor;
    ages_in_range = (monitor.act >= 0) && (monitor.rd >= 0) && (monitor.wr >= 0)
                  && (monitor.mrs >= 0) && (monitor.pde >= 0) && (monitor.pdx >= 0)
                  && (monitor.sre >= 0) && (monitor.srx >= 0);
    for (int p = 0; p < NUM_PC; p++) begin
      ages_in_range = ages_in_range && (monitor.pc[p].column >= 0) && (monitor.pc[p].rd >= 0)
                    && (monitor.pc[p].wr >= 0) && (monitor.pc[p].refresh >= 0);
      for (int k = 0; k < WINDOW_ACTS; k++) begin
        ages_in_range = ages_in_range && (monitor.pc[p].window[k] >= 0);
      end
      for (int b = 0; b < NB; b++) begin
        ages_in_range = ages_in_range && (monitor.pc[p].bank[b].act >= 0)
                      && (monitor.pc[p].bank[b].rd >= 0) && (monitor.pc[p].bank[b].wr >= 0)
                      && (monitor.pc[p].bank[b].refsb >= 0)
                      && (monitor.pc[p].bank[b].pre >= pre_floor);
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      check_ages : assert (ages_in_range);
    end
  end
`endif

  // reachability of the interesting cases
  logic act_slot_one;
  logic fifth_act;
  logic quick_read;
  logic refresh_seen;
  logic full_cycle;

  always_comb begin
    act_slot_one = issue_row[1].cmd == ROW_ACT;
    fifth_act    = 1'b0;
    quick_read   = 1'b0;
    refresh_seen = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      fifth_act = fifth_act || ((issue_row[s].cmd == ROW_ACT)
                && (monitor.pc[issue_row[s].pc].window[WINDOW_ACTS-1] < age_t'(AGE_NEVER)));
      quick_read = quick_read || ((issue_col[s].cmd == COL_RDA)
                 && (monitor.pc[issue_col[s].pc].column < age_t'(8)));
      refresh_seen = refresh_seen || (issue_row[s].cmd inside {ROW_REF, ROW_SRX});
    end
    full_cycle = (issue_col[0].cmd != COL_NOP) && (issue_col[1].cmd != COL_NOP)
               && (issue_row[0].cmd != ROW_NOP);
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      cover_fifth_act : cover (fifth_act);
      cover_act_slot_one : cover (act_slot_one);
      cover_quick_read : cover (quick_read);
      cover_refresh : cover (refresh_seen);
      cover_full_cycle : cover (full_cycle);
    end
  end
`else

  a_state :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.state);

  a_bank_range :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.bank_range);

  a_open_row :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.open_row);

  a_row_bus :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.row_bus);

  a_trc :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.trc);

  a_trrd :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.trrd);

  a_tfaw :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.tfaw);

  a_trcd :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.trcd);

  a_tras :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.tras);

  a_trrefd :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.trrefd);

  a_trp :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.trp);

  a_tccd :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.tccd);

  a_trtw :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.trtw);

  a_twtr :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.twtr);

  a_trtp :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.trtp);

  a_twr :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.twr);

  a_read_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.read_entry);

  a_trfc :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.trfc);

  a_trfcsb :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.trfcsb);

  a_tmrd :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.tmrd);

  a_tcke :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.tcke);

  a_txp :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.txp);

  a_txs :
  assert property (@(posedge clk) disable iff (!rst_n) !all_hits.txs);

  a_bank_state :
  assert property (@(posedge clk) disable iff (!rst_n) bank_open == table_open);

  a_bank_row :
  assert property (@(posedge clk) disable iff (!rst_n) !row_mismatch);

  a_ages :
  assert property (@(posedge clk) disable iff (!rst_n) ages_in_range);

  a_power :
  assert property (@(posedge clk) disable iff (!rst_n) power == monitor.power);
`endif

endmodule
