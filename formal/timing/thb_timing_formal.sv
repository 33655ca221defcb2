module thb_timing_formal
  import thb_pkg::*;
#(
    parameter int unsigned NUM_OFFERS = 2
) (
    input logic                               clk,
    input thb_timing_t                        timing,
    input logic         [NUM_OFFERS-1:0]      row_valid,
    input thb_row_cmd_e [NUM_OFFERS-1:0]      row_cmd,
    input logic         [NUM_OFFERS-1:0]      row_pc,
    input logic         [NUM_OFFERS-1:0][2:0] row_bank,
    input logic         [NUM_OFFERS-1:0]      row_row,
    input logic         [NUM_OFFERS-1:0]      col_valid,
    input thb_col_cmd_e [NUM_OFFERS-1:0]      col_cmd,
    input logic         [NUM_OFFERS-1:0]      col_pc,
    input logic         [NUM_OFFERS-1:0][2:0] col_bank,
    input logic         [NUM_OFFERS-1:0]      col_row,
    input logic         [ NUM_SLOTS-1:0]      row_take,
    input logic         [ NUM_SLOTS-1:0]      col_take,
    input logic         [ NUM_SLOTS-1:0]      row_pick,
    input logic         [ NUM_SLOTS-1:0]      col_pick
);

  localparam thb_cfg_t CFG = '{NUM_BANKS: 4, QUEUE_DEPTH: 8, ROW_WIDTH: 14, AXI_ID_WIDTH: 8};
  localparam int unsigned NB = CFG.NUM_BANKS;
  localparam int unsigned RW = CFG.ROW_WIDTH;
  localparam int unsigned WINDOW_ACTS = 4;
  localparam int unsigned RESET_CYCLES = 1;

  // Ages are slot distances from the last command of a kind to the slot being checked. A negative
  // age is an auto-precharge that has not taken effect yet. Ages stop at AGE_NEVER, which is above
  // every timing the harness can program.
  localparam int AGE_WIDTH_BITS = 7;
  localparam int AGE_NEVER = 40;

  typedef logic signed [AGE_WIDTH_BITS-1:0] age_t;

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

  // reset for the first cycle
  // The engine takes the reset asynchronously and the monitor synchronously.
  // verilator lint_off SYNCASYNCNET
  logic [1:0] reset_count;
  logic       rst_n;
  // verilator lint_on SYNCASYNCNET

  initial reset_count = '0;

  always @(posedge clk) begin
    if (reset_count != 2'(RESET_CYCLES)) begin
      reset_count <= reset_count + 1'b1;
    end
  end

  assign rst_n = reset_count == 2'(RESET_CYCLES);

  // timing registers, held for the whole run
  thb_timing_t timing_prev;
  logic        timing_held;
  thb_rcfg_t   rcfg;

  initial timing_held = 1'b0;

  always @(posedge clk) begin
    timing_prev <= timing;
    timing_held <= 1'b1;
  end

  always_comb begin
    if (timing_held) begin
      assume (timing == timing_prev);
    end
  end

  always_comb begin
    rcfg        = '0;
    rcfg.timing = timing;
  end

  function automatic logic short_range(input logic [TIMING_WIDTH-1:0] value);
    return (value >= 2) && (value <= 8);
  endfunction

  function automatic logic long_range(input logic [LONG_TIMING_WIDTH-1:0] value);
    return (value >= 2) && (value <= 16);
  endfunction

  always_comb begin
    assume (short_range(timing.rl));
    assume (short_range(timing.wl));
    assume (short_range(timing.trcd));
    assume (short_range(timing.trp));
    assume (short_range(timing.tras));
    assume (short_range(timing.trc));
    assume (short_range(timing.trrd));
    assume ((timing.tfaw >= 2) && (timing.tfaw <= 16));
    assume (short_range(timing.tccd));
    assume (short_range(timing.twtr));
    assume (short_range(timing.trtw));
    assume (short_range(timing.twr));
    assume (short_range(timing.trtp));
    assume (short_range(timing.trrefd));
    assume (short_range(timing.txp));
    assume (short_range(timing.tcke));
    assume (short_range(timing.tmrd));
    assume (long_range(timing.trfc));
    assume (long_range(timing.trfcsb));
    assume (long_range(timing.txs));
  end

  // candidates
  // The engine builds the same logic for every candidate index, so two row and two column
  // candidates of different sources are offered and the rest stay empty. Bank numbers reach 7 to
  // cover out-of-range banks, and two rows per bank are enough to tell a hit from a miss.
  localparam int unsigned ROW_SOURCE[NUM_OFFERS] = '{RC_ACT0, RC_MAINT};
  localparam int unsigned COL_SOURCE[NUM_OFFERS] = '{CC_PC0, CC_INIT};

  thb_row_cand_t [NUM_ROW_CAND-1:0] row_cand;
  thb_col_cand_t [NUM_COL_CAND-1:0] col_cand;

  always_comb begin
    row_cand = '0;
    col_cand = '0;
    for (int k = 0; k < NUM_OFFERS; k++) begin
      row_cand[ROW_SOURCE[k]].valid = row_valid[k];
      row_cand[ROW_SOURCE[k]].cmd   = row_cmd[k];
      row_cand[ROW_SOURCE[k]].pc    = row_pc[k];
      row_cand[ROW_SOURCE[k]].bank  = MAX_BANK_WIDTH'(row_bank[k]);
      row_cand[ROW_SOURCE[k]].row   = MAX_ROW_WIDTH'(row_row[k]);
      col_cand[COL_SOURCE[k]].valid = col_valid[k];
      col_cand[COL_SOURCE[k]].cmd   = col_cmd[k];
      col_cand[COL_SOURCE[k]].pc    = col_pc[k];
      col_cand[COL_SOURCE[k]].bank  = MAX_BANK_WIDTH'(col_bank[k]);
      col_cand[COL_SOURCE[k]].row   = MAX_ROW_WIDTH'(col_row[k]);
    end
  end

  logic          [NUM_ROW_CAND-1:0][    NUM_SLOTS-1:0]         row_ok;
  logic          [NUM_COL_CAND-1:0][    NUM_SLOTS-1:0]         col_ok;
  logic          [    NUM_CAND-1:0][     NUM_CAND-1:0]         pair_cross;
  logic          [NUM_ROW_CAND-1:0][ NUM_COL_CAND-1:0]         pair_same;
  thb_row_slot_t [   NUM_SLOTS-1:0]                            issue_row;
  thb_col_slot_t [   NUM_SLOTS-1:0]                            issue_col;
  logic          [   NUM_SLOTS-1:0][MAX_ROW_WIDTH-1:0]         issue_col_row;
  logic          [      NUM_PC-1:0][           NB-1:0]         bank_open;
  logic          [      NUM_PC-1:0][           NB-1:0][RW-1:0] bank_row;
  // the ACT outlook is for the schedulers and has no rule of its own
  // verilator lint_off UNUSEDSIGNAL
  logic          [      NUM_PC-1:0][           NB-1:0]         act_soon;
  // verilator lint_on UNUSEDSIGNAL

  thb_timing #(
      .CFG(CFG)
  ) u_timing (
      .clk       (clk),
      .rst_n     (rst_n),
      .rcfg      (rcfg),
      .row_cand  (row_cand),
      .col_cand  (col_cand),
      .row_ok    (row_ok),
      .col_ok    (col_ok),
      .pair_cross(pair_cross),
      .pair_same (pair_same),
      .issue_row (issue_row),
      .issue_col (issue_col),
      .bank_open (bank_open),
      .bank_row  (bank_row),
      .act_soon  (act_soon)
  );

  // packer
  // A pick is placed only when the engine allows it alone in its slot and the pair tables allow it
  // next to the picks already placed. The same candidate is never placed twice in one cycle.
  logic          [NUM_SLOTS-1:0] row_placed;
  logic          [NUM_SLOTS-1:0] col_placed;
  thb_row_cand_t [NUM_SLOTS-1:0] row_chosen;
  thb_col_cand_t [NUM_SLOTS-1:0] col_chosen;

  always_comb begin
    logic [NUM_SLOTS-1:0][NUM_ROW_CAND-1:0] row_hot;
    logic [NUM_SLOTS-1:0][NUM_COL_CAND-1:0] col_hot;
    logic [ NUM_CAND-1:0]                   first_placed;
    logic [NUM_SLOTS-1:0]                   row_legal;
    logic [NUM_SLOTS-1:0]                   col_legal;
    logic                                   same_row;
    logic                                   same_col;
    logic                                   row_crossed;
    logic                                   col_crossed;
    logic [NUM_SLOTS-1:0]                   row_col_same;

    // one-hot picks, out-of-range picks place nothing
    for (int s = 0; s < NUM_SLOTS; s++) begin
      row_legal[s]  = 1'b0;
      col_legal[s]  = 1'b0;
      row_chosen[s] = '0;
      col_chosen[s] = '0;
      for (int i = 0; i < NUM_ROW_CAND; i++) begin
        row_hot[s][i] = row_take[s] && (i == ROW_SOURCE[row_pick[s]]);
        if (row_hot[s][i]) begin
          row_legal[s]  = row_ok[i][s];
          row_chosen[s] = row_cand[i];
        end
      end
      for (int j = 0; j < NUM_COL_CAND; j++) begin
        col_hot[s][j] = col_take[s] && (j == COL_SOURCE[col_pick[s]]);
        if (col_hot[s][j]) begin
          col_legal[s]  = col_ok[j][s];
          col_chosen[s] = col_cand[j];
        end
      end
    end

    // row and column command sharing a slot
    for (int s = 0; s < NUM_SLOTS; s++) begin
      row_col_same[s] = 1'b0;
      for (int i = 0; i < NUM_ROW_CAND; i++) begin
        for (int j = 0; j < NUM_COL_CAND; j++) begin
          row_col_same[s] = row_col_same[s] || (row_hot[s][i] && col_hot[s][j] && pair_same[i][j]);
        end
      end
    end

    row_placed[0] = rst_n && row_legal[0];
    col_placed[0] = rst_n && col_legal[0] && !(row_placed[0] && row_col_same[0]);

    // slot 0 against slot 1
    first_placed[NUM_ROW_CAND-1:0] = row_placed[0] ? row_hot[0] : '0;
    first_placed[NUM_CAND-1:NUM_ROW_CAND] = col_placed[0] ? col_hot[0] : '0;
    same_row = (first_placed[NUM_ROW_CAND-1:0] & row_hot[1]) != '0;
    same_col = (first_placed[NUM_CAND-1:NUM_ROW_CAND] & col_hot[1]) != '0;
    row_crossed = 1'b0;
    col_crossed = 1'b0;
    for (int a = 0; a < NUM_CAND; a++) begin
      for (int i = 0; i < NUM_ROW_CAND; i++) begin
        row_crossed = row_crossed || (first_placed[a] && row_hot[1][i] && pair_cross[a][i]);
      end
      for (int j = 0; j < NUM_COL_CAND; j++) begin
        col_crossed = col_crossed
                    || (first_placed[a] && col_hot[1][j] && pair_cross[a][NUM_ROW_CAND+j]);
      end
    end

    row_placed[1] = rst_n && row_legal[1] && !same_row && !row_crossed;
    col_placed[1] = rst_n && col_legal[1] && !same_col && !col_crossed
                  && !(row_placed[1] && row_col_same[1]);

    for (int s = 0; s < NUM_SLOTS; s++) begin
      issue_row[s]     = '0;
      issue_col[s]     = '0;
      issue_col_row[s] = '0;
      issue_row[s].cmd = ROW_NOP;
      issue_col[s].cmd = COL_NOP;
      if (row_placed[s]) begin
        issue_row[s].cmd  = row_chosen[s].cmd;
        issue_row[s].pc   = row_chosen[s].pc;
        issue_row[s].bank = row_chosen[s].bank;
        issue_row[s].row  = row_chosen[s].row;
      end
      if (col_placed[s]) begin
        issue_col[s].cmd   = col_chosen[s].cmd;
        issue_col[s].pc    = col_chosen[s].pc;
        issue_col[s].bank  = col_chosen[s].bank;
        issue_col[s].col   = col_chosen[s].col;
        issue_col[s].mr_op = col_chosen[s].mr_op;
        issue_col_row[s]   = col_chosen[s].row;
      end
    end
  end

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
  function automatic age_t auto_precharge(input bank_t bank, input age_t recovery, input thb_timing_t tm);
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
            result.pc[p].bank[b].pre =
                auto_precharge(state.pc[p].bank[b], age_t'(tm.trtp), tm);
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
            result.pc[p].bank[b].pre = auto_precharge(state.pc[p].bank[b],
                                                      age_t'(tm.wl) + age_t'(2) + age_t'(tm.twr), tm);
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

  always_comb begin
    if (rst_n) begin
      check_bank_open : assert (bank_open == table_open);
      check_bank_row : assert (!row_mismatch);
    end
  end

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

  always_comb begin
    if (rst_n) begin
      cover_fifth_act : cover (fifth_act);
      cover_act_slot_one : cover (act_slot_one);
      cover_quick_read : cover (quick_read);
      cover_refresh : cover (refresh_seen);
      cover_full_cycle : cover (full_cycle);
    end
  end

`ifndef SYNTHESIS
  a_state :
  assert property (@(posedge clk) rst_n |-> !all_hits.state);
  a_bank_range :
  assert property (@(posedge clk) rst_n |-> !all_hits.bank_range);
  a_open_row :
  assert property (@(posedge clk) rst_n |-> !all_hits.open_row);
  a_row_bus :
  assert property (@(posedge clk) rst_n |-> !all_hits.row_bus);
  a_trc :
  assert property (@(posedge clk) rst_n |-> !all_hits.trc);
  a_trrd :
  assert property (@(posedge clk) rst_n |-> !all_hits.trrd);
  a_tfaw :
  assert property (@(posedge clk) rst_n |-> !all_hits.tfaw);
  a_trcd :
  assert property (@(posedge clk) rst_n |-> !all_hits.trcd);
  a_tras :
  assert property (@(posedge clk) rst_n |-> !all_hits.tras);
  a_trrefd :
  assert property (@(posedge clk) rst_n |-> !all_hits.trrefd);
  a_trp :
  assert property (@(posedge clk) rst_n |-> !all_hits.trp);
  a_tccd :
  assert property (@(posedge clk) rst_n |-> !all_hits.tccd);
  a_trtw :
  assert property (@(posedge clk) rst_n |-> !all_hits.trtw);
  a_twtr :
  assert property (@(posedge clk) rst_n |-> !all_hits.twtr);
  a_trtp :
  assert property (@(posedge clk) rst_n |-> !all_hits.trtp);
  a_twr :
  assert property (@(posedge clk) rst_n |-> !all_hits.twr);
  a_read_entry :
  assert property (@(posedge clk) rst_n |-> !all_hits.read_entry);
  a_trfc :
  assert property (@(posedge clk) rst_n |-> !all_hits.trfc);
  a_trfcsb :
  assert property (@(posedge clk) rst_n |-> !all_hits.trfcsb);
  a_tmrd :
  assert property (@(posedge clk) rst_n |-> !all_hits.tmrd);
  a_tcke :
  assert property (@(posedge clk) rst_n |-> !all_hits.tcke);
  a_txp :
  assert property (@(posedge clk) rst_n |-> !all_hits.txp);
  a_txs :
  assert property (@(posedge clk) rst_n |-> !all_hits.txs);
  a_bank_state :
  assert property (@(posedge clk) rst_n |-> bank_open == table_open);
  a_bank_row :
  assert property (@(posedge clk) rst_n |-> !row_mismatch);
`endif

endmodule
