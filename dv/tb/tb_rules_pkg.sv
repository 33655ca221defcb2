// the bench mixes int and longint arithmetic freely
/* verilator lint_off WIDTH */
package tb_rules_pkg;

  import thb_pkg::*;
  import tb_pkg::*;

  localparam longint NEVER = -(longint'(1) << 40);

  // a waiting request that needs an ACT, for the earliest-slot measurement
  typedef struct {
    bit pc;
    int bank;
    int row;
    longint from_slot;
    longint legal_slots[$];
  } tb_act_need_t;

  // a late ACT and the earlier slot in which the rules allowed it
  typedef struct {
    int pc;
    int bank;
    int row;
    longint slot;
    longint legal_slot;
    longint from_slot;
  } tb_late_act_t;

  typedef struct {
    longint slot;
    thb_row_cmd_e cmd;
    int pc;
    int bank;
  } tb_row_event_t;

  // device timing and state rules, applied to every command seen at the PHY
  class tb_rules;

    // bank state
    bit open[NUM_PC][BANK_LIMIT];
    longint last_act[NUM_PC][BANK_LIMIT];
    longint closed_at[NUM_PC][BANK_LIMIT];
    longint last_rd[NUM_PC][BANK_LIMIT];
    longint last_wr[NUM_PC][BANK_LIMIT];
    longint last_refsb[NUM_PC][BANK_LIMIT];
    int open_row[NUM_PC][BANK_LIMIT];
    int last_wr_row[NUM_PC][BANK_LIMIT];

    // pseudo-channel state
    longint act_times[NUM_PC][$];
    int last_act_bank[NUM_PC];
    longint pc_last_col[NUM_PC];
    longint pc_last_rd[NUM_PC];
    longint pc_last_wr[NUM_PC];
    longint last_ref[NUM_PC];
    longint pc_last_refsb[NUM_PC];
    int last_refsb_bank[NUM_PC];
    bit refreshed_in_round[NUM_PC][BANK_LIMIT];

    // channel state
    longint last_row_act;
    longint last_mrs;
    longint last_pde;
    longint last_pdx;
    longint last_sre;
    longint last_srx;
    longint last_paid;
    longint any_last_rd;
    longint any_last_wr;
    thb_power_e power;
    bit stopped;

    // device reset and init order
    bit dram_reset_prev = 1'b0;
    longint reset_low_since = NEVER;
    longint init_start = NEVER;
    longint ready_since = NEVER;
    longint cke_rise_slot;
    bit cke_raised;
    bit prea_done[NUM_PC];
    int last_mr_index;
    bit mrs_written[NUM_MR];
    bit init_complete;

    // refresh debt in commands, per PC
    bit refresh_armed;
    bit refresh_running;
    longint refresh_stop_slot = -1;
    bit irq_prev;
    int debt[NUM_PC];
    longint interval_count[NUM_PC];
    bit over_limit[NUM_PC];
    int max_debt_seen[NUM_PC];
    int refresh_commands[NUM_PC];
    bit [TEMP_WIDTH-1:0] temp_prev;

    // counters for reports
    longint unsigned commands_seen;
    longint unsigned col_commands;
    longint unsigned write_commands;
    longint unsigned act_count[NUM_PC];

    // earliest-slot measurement
    bit measure_acts;
    tb_act_need_t needs[$];
    tb_row_event_t history[$];
    longint unsigned measured_acts;
    longint unsigned late_acts;
    tb_late_act_t late_log[$];

    function new();
      reset_all();
    endfunction

    function void reset_all();
      for (int pc = 0; pc < NUM_PC; pc++) begin
        for (int bank = 0; bank < BANK_LIMIT; bank++) begin
          open[pc][bank] = 1'b0;
          last_act[pc][bank] = NEVER;
          closed_at[pc][bank] = NEVER;
          last_rd[pc][bank] = NEVER;
          last_wr[pc][bank] = NEVER;
          last_refsb[pc][bank] = NEVER;
          open_row[pc][bank] = -1;
          last_wr_row[pc][bank] = -1;
          refreshed_in_round[pc][bank] = 1'b0;
        end
        act_times[pc].delete();
        last_act_bank[pc] = -1;
        pc_last_col[pc] = NEVER;
        pc_last_rd[pc] = NEVER;
        pc_last_wr[pc] = NEVER;
        last_ref[pc] = NEVER;
        pc_last_refsb[pc] = NEVER;
        last_refsb_bank[pc] = -1;
        prea_done[pc] = 1'b0;
        debt[pc] = 0;
        interval_count[pc] = 0;
        over_limit[pc] = 1'b0;
        max_debt_seen[pc] = 0;
        refresh_commands[pc] = 0;
        act_count[pc] = 0;
      end
      last_row_act = NEVER;
      last_mrs = NEVER;
      last_pde = NEVER;
      last_pdx = NEVER;
      last_sre = NEVER;
      last_srx = NEVER;
      last_paid = NEVER;
      any_last_rd = NEVER;
      any_last_wr = NEVER;
      power = PWR_ACTIVE;
      stopped = 1'b0;
      cke_rise_slot = NEVER;
      cke_raised = 1'b0;
      last_mr_index = -1;
      foreach (mrs_written[i]) mrs_written[i] = 1'b0;
      init_complete   = 1'b0;
      refresh_armed   = 1'b0;
      refresh_running = 1'b0;
      needs.delete();
      history.delete();
      late_log.delete();
      commands_seen = 0;
      col_commands  = 0;
    endfunction

    function void rule(bit ok, longint slot, string command, string name);
      check_count++;
      if (!ok) fail_check($sformatf("slot %0d %s: violates %s", slot, command, name));
    endfunction

    function void after(longint slot, longint earlier, int distance, string command, string name);
      rule(slot >= earlier + distance, slot, command, $sformatf(
           "%s (%0d slots after slot %0d, needs %0d)", name, slot - earlier, earlier, distance));
    endfunction

    function string row_text(thb_row_slot_t cmd);
      case (cmd.cmd)
        ROW_ACT: return $sformatf("ACT PC%0d bank %0d row %0d", cmd.pc, cmd.bank, cmd.row);
        ROW_PRE, ROW_REFSB: return $sformatf("%s PC%0d bank %0d", cmd.cmd.name(), cmd.pc, cmd.bank);
        ROW_PREA, ROW_REF: return $sformatf("%s PC%0d", cmd.cmd.name(), cmd.pc);
        default: return cmd.cmd.name();
      endcase
    endfunction

    function string col_text(thb_col_slot_t cmd);
      if (cmd.cmd == COL_MRS) return $sformatf("MRS MR%0d = %h", cmd.bank[3:0], cmd.mr_op);
      return $sformatf("%s PC%0d bank %0d col %0d", cmd.cmd.name(), cmd.pc, cmd.bank, cmd.col);
    endfunction

    // rules that hold for every command
    function void channel_rules(longint slot, string text, bit is_pdx, bit is_srx);
      after(slot, last_mrs, timing.tmrd, text, "MRS to any command (tMRD)");
      after(slot, last_pdx, timing.txp, text, "PDX to any command (tXP)");
      after(slot, last_srx, timing.txs, text, "SRX to any command (tXS)");
      rule(!stopped, slot, text, "command after shutdown completed");
      if (power == PWR_POWER_DOWN) rule(is_pdx, slot, text, "command other than PDX in power-down");
      if (power == PWR_SELF_REF) rule(is_srx, slot, text, "command other than SRX in self-refresh");
    endfunction

    // earliest slot at which an ACT to a closed bank is allowed by the commands so far
    function longint earliest_act(int pc, int bank);
      longint earliest;
      earliest = last_mrs + timing.tmrd;
      if (last_pdx + timing.txp > earliest) earliest = last_pdx + timing.txp;
      if (last_srx + timing.txs > earliest) earliest = last_srx + timing.txs;
      if (last_row_act + 2 > earliest) earliest = last_row_act + 2;
      if (closed_at[pc][bank] + timing.trp > earliest) earliest = closed_at[pc][bank] + timing.trp;
      if (last_act[pc][bank] + timing.trc > earliest) earliest = last_act[pc][bank] + timing.trc;
      if (last_refsb[pc][bank] + timing.trfcsb > earliest)
        earliest = last_refsb[pc][bank] + timing.trfcsb;
      if (last_ref[pc] + timing.trfc > earliest) earliest = last_ref[pc] + timing.trfc;
      if (act_times[pc].size() != 0 && act_times[pc][$] + timing.trrd > earliest)
        earliest = act_times[pc][$] + timing.trrd;
      if (act_times[pc].size() >= 4 && act_times[pc][$-3] + timing.tfaw > earliest)
        earliest = act_times[pc][$-3] + timing.tfaw;
      if (last_refsb_bank[pc] != bank && pc_last_refsb[pc] + timing.trrefd > earliest)
        earliest = pc_last_refsb[pc] + timing.trrefd;
      return earliest;
    endfunction

    function void precharge_rules(int pc, int bank, longint slot, string text);
      string where;
      where = $sformatf(" of bank %0d", bank);
      after(slot, last_act[pc][bank], timing.tras, text, {"ACT to PRE (tRAS)", where});
      after(slot, last_rd[pc][bank], timing.trtp, text, {"RD to PRE (tRTP)", where});
      after(slot, last_wr[pc][bank], timing.wl + 2 + timing.twr, text, {
            "WR to PRE (WL + 2 + tWR)", where});
      closed_at[pc][bank] = slot;
      open[pc][bank] = 1'b0;
    endfunction

    function void closed_for_refresh(int pc, int bank, longint slot, string text);
      string where;
      where = $sformatf(" of bank %0d", bank);
      rule(!open[pc][bank], slot, text, {"refresh with an open bank", where});
      after(slot, closed_at[pc][bank], timing.trp, text, {"PRE to refresh (tRP)", where});
    endfunction

    function void row_command(thb_row_slot_t cmd, longint slot);
      int pc;
      int bank;
      string text;
      pc   = int'(cmd.pc);
      bank = int'(cmd.bank);
      text = row_text(cmd);
      commands_seen++;
      channel_rules(slot, text, cmd.cmd == ROW_PDX, cmd.cmd == ROW_SRX);
      after(slot, last_row_act, 2, text, "ACT to any row command (2)");
      rule(cke_raised, slot, text, "command before CKE was raised");
      if (!init_complete)
        rule(cmd.cmd == ROW_PREA && !prea_done[pc] && (pc == 0 || prea_done[0]), slot, text,
             "command out of the init order (PREA to PC0, PREA to PC1, MRS)");
      if (cmd.cmd inside {ROW_ACT, ROW_PRE, ROW_PREA, ROW_REF, ROW_REFSB})
        after(slot, last_ref[pc], timing.trfc, text, "REF to any command of the PC (tRFC)");
      if (cmd.cmd inside {ROW_ACT, ROW_PRE, ROW_REFSB})
        rule(bank < num_banks, slot, text, "bank outside the build");

      case (cmd.cmd)
        ROW_ACT: begin
          rule(!open[pc][bank], slot, text, "ACT to an open bank");
          rule(int'(cmd.row) < (1 << row_width), slot, text, "row outside the build");
          after(slot, closed_at[pc][bank], timing.trp, text, "PRE to ACT (tRP)");
          after(slot, last_act[pc][bank], timing.trc, text, "ACT to ACT, same bank (tRC)");
          if (act_times[pc].size() != 0)
            after(slot, act_times[pc][$], timing.trrd, text, "ACT to ACT of the PC (tRRD)");
          if (act_times[pc].size() >= 4)
            after(slot, act_times[pc][$-3], timing.tfaw, text, "fifth ACT in the window (tFAW)");
          after(slot, last_refsb[pc][bank], timing.trfcsb, text,
                "REFSB to ACT, same bank (tRFCSB)");
          if (last_refsb_bank[pc] != bank)
            after(slot, pc_last_refsb[pc], timing.trrefd, text,
                  "REFSB to ACT, other bank (tRREFD)");
          open[pc][bank] = 1'b1;
          open_row[pc][bank] = int'(cmd.row);
          last_act[pc][bank] = slot;
          last_rd[pc][bank] = NEVER;
          last_wr[pc][bank] = NEVER;
          act_times[pc].push_back(slot);
          if (act_times[pc].size() > 8) void'(act_times[pc].pop_front());
          last_act_bank[pc] = bank;
          last_row_act = slot;
          act_count[pc]++;
          act_issued(pc, bank, int'(cmd.row), slot);
        end
        ROW_PRE: if (open[pc][bank]) precharge_rules(pc, bank, slot, text);
        ROW_PREA: begin
          for (int b = 0; b < num_banks; b++) if (open[pc][b]) precharge_rules(pc, b, slot, text);
          if (!init_complete) begin
            if (pc == 0)
              after(slot, cke_rise_slot, timing.txp, text, "first PREA after CKE rise (tXP)");
            prea_done[pc] = 1'b1;
          end
        end
        ROW_REF: begin
          for (int b = 0; b < num_banks; b++) begin
            closed_for_refresh(pc, b, slot, text);
            after(slot, last_refsb[pc][b], timing.trfcsb, text, $sformatf(
                  "REFSB to REF (tRFCSB) of bank %0d", b));
          end
          last_ref[pc] = slot;
          refresh_paid(pc, slot, text);
        end
        ROW_REFSB: begin
          closed_for_refresh(pc, bank, slot, text);
          after(slot, last_refsb[pc][bank], timing.trfcsb, text,
                "REFSB to REFSB, same bank (tRFCSB)");
          if (last_refsb_bank[pc] != bank)
            after(slot, pc_last_refsb[pc], timing.trrefd, text,
                  "REFSB to REFSB, other bank (tRREFD)");
          if (last_act_bank[pc] != bank && act_times[pc].size() != 0)
            after(slot, act_times[pc][$], timing.trrefd, text, "ACT to REFSB, other bank (tRREFD)");
          rule(!refreshed_in_round[pc][bank], slot, text,
               "bank refreshed twice in one round of its PC");
          last_refsb[pc][bank] = slot;
          pc_last_refsb[pc] = slot;
          last_refsb_bank[pc] = bank;
          refreshed_in_round[pc][bank] = 1'b1;
          begin
            bit round_done;
            round_done = 1'b1;
            for (int b = 0; b < num_banks; b++) round_done &= refreshed_in_round[pc][b];
            if (round_done) for (int b = 0; b < num_banks; b++) refreshed_in_round[pc][b] = 1'b0;
          end
          refresh_paid(pc, slot, text);
        end
        ROW_PDE: begin
          refresh_paid_up(slot, text);
          after(slot, any_last_rd, timing.rl + 2, text, "RD to PDE (RL + 2)");
          after(slot, any_last_wr, timing.wl + 2 + timing.twr, text, "WR to PDE (WL + 2 + tWR)");
          power = PWR_POWER_DOWN;
          last_pde = slot;
        end
        ROW_PDX: begin
          rule(power == PWR_POWER_DOWN, slot, text, "PDX outside power-down");
          after(slot, last_pde, timing.tcke, text, "PDE to PDX (tCKE)");
          power = PWR_ACTIVE;
          last_pdx = slot;
        end
        ROW_SRE: begin
          sre_paid_up(slot, text);
          for (int p = 0; p < NUM_PC; p++) begin
            after(slot, last_ref[p], timing.trfc, text, $sformatf("REF to SRE (tRFC) of PC%0d", p));
            for (int b = 0; b < num_banks; b++) begin
              rule(!open[p][b], slot, text, $sformatf("SRE with PC%0d bank %0d open", p, b));
              after(slot, closed_at[p][b], timing.trp, text, $sformatf(
                    "PRE to SRE (tRP) of PC%0d bank %0d", p, b));
              after(slot, last_refsb[p][b], timing.trfcsb, text, $sformatf(
                    "REFSB to SRE (tRFCSB) of PC%0d bank %0d", p, b));
            end
          end
          after(slot, any_last_rd, timing.rl + 2, text, "RD to SRE (RL + 2)");
          after(slot, any_last_wr, timing.wl + 2 + timing.twr, text, "WR to SRE (WL + 2 + tWR)");
          power = PWR_SELF_REF;
          last_sre = slot;
          for (int p = 0; p < NUM_PC; p++) begin
            debt[p] = 0;
            interval_count[p] = 0;
          end
        end
        ROW_SRX: begin
          rule(power == PWR_SELF_REF, slot, text, "SRX outside self-refresh");
          after(slot, last_sre, timing.tcke, text, "SRE to SRX (tCKE)");
          power = PWR_ACTIVE;
          last_srx = slot;
        end
        default: ;
      endcase
      history.push_back('{slot, cmd.cmd, pc, bank});
      while (history.size() != 0 && history[0].slot < slot - 256) void'(history.pop_front());
    endfunction

    function void col_command(thb_col_slot_t cmd, longint slot);
      int pc;
      int bank;
      string text;
      longint precharge_at;
      pc   = int'(cmd.pc);
      bank = int'(cmd.bank);
      text = col_text(cmd);
      commands_seen++;
      col_commands++;
      channel_rules(slot, text, 1'b0, 1'b0);
      rule(cke_raised, slot, text, "command before CKE was raised");

      if (cmd.cmd == COL_MRS) begin
        int index;
        index = int'(cmd.bank[3:0]);
        rule(!init_complete, slot, text, "MRS after initialization");
        rule(prea_done[0] && prea_done[1], slot, text, "MRS before PREA of both pseudo-channels");
        for (int p = 0; p < NUM_PC; p++) begin
          for (int b = 0; b < num_banks; b++) begin
            rule(!open[p][b], slot, text, $sformatf("MRS with PC%0d bank %0d open", p, b));
            after(slot, closed_at[p][b], timing.trp, text, $sformatf(
                  "PRE to MRS (tRP) of PC%0d bank %0d", p, b));
          end
        end
        rule(mr_enable[index], slot, text, "MRS to a mode register that is not enabled");
        rule(index > last_mr_index, slot, text, "MRS out of ascending order or repeated");
        rule(cmd.mr_op == mr_value[index], slot, text, $sformatf(
             "MR%0d programmed %h", index, mr_value[index]));
        mrs_written[index] = 1'b1;
        last_mr_index = index;
        last_mrs = slot;
        return;
      end

      rule(init_complete, slot, text, "column command before the init PREA and MRS");
      rule(bank < num_banks, slot, text, "bank outside the build");
      rule(open[pc][bank], slot, text, "column command to a closed bank");
      after(slot, last_act[pc][bank], timing.trcd, text, "ACT to column command (tRCD)");
      after(slot, last_ref[pc], timing.trfc, text, "REF to any command of the PC (tRFC)");
      after(slot, pc_last_col[pc], timing.tccd, text, "column to column command of the PC (tCCD)");
      if (cmd.cmd inside {COL_RD, COL_RDA}) begin
        after(slot, pc_last_wr[pc], timing.wl + 2 + timing.twtr, text, "WR to RD (WL + 2 + tWTR)");
        pc_last_rd[pc] = slot;
        any_last_rd = slot;
        last_rd[pc][bank] = slot;
      end else begin
        after(slot, pc_last_rd[pc], timing.trtw, text, "RD to WR (tRTW)");
        pc_last_wr[pc] = slot;
        any_last_wr = slot;
        last_wr_row[pc][bank] = open_row[pc][bank];
        write_commands++;
        last_wr[pc][bank] = slot;
      end

      // auto-precharge in the first slot an explicit PRE would have been legal
      if (cmd.cmd inside {COL_RDA, COL_WRA}) begin
        precharge_at = last_act[pc][bank] + timing.tras;
        if (last_rd[pc][bank] + timing.trtp > precharge_at)
          precharge_at = last_rd[pc][bank] + timing.trtp;
        if (last_wr[pc][bank] + timing.wl + 2 + timing.twr > precharge_at)
          precharge_at = last_wr[pc][bank] + timing.wl + 2 + timing.twr;
        closed_at[pc][bank] = precharge_at;
        open[pc][bank] = 1'b0;
      end
      pc_last_col[pc] = slot;
    endfunction

    // a row and a column command in one slot
    function void same_slot(thb_row_slot_t row, thb_col_slot_t col, longint slot);
      string text;
      if (row.cmd == ROW_NOP || col.cmd == COL_NOP) return;
      text = {row_text(row), " beside ", col_text(col)};
      if (row.cmd inside {ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX} || col.cmd == COL_MRS)
        rule(1'b0, slot, text, "power command or MRS sharing its slot");
      else if (row.cmd inside {ROW_PREA, ROW_REF})
        rule(row.pc != col.pc, slot, text, "PC-wide command beside a column command of the PC");
      else if (row.cmd inside {ROW_ACT, ROW_PRE, ROW_REFSB})
        rule(row.pc != col.pc || row.bank != col.bank, slot, text,
             "bank command beside a column command of the bank");
    endfunction

    // refresh debt
    function longint interval_slots(bit [TEMP_WIDTH-1:0] code);
      longint base;
      base = longint'(timing.trefi);
      case (temp_rate[code])
        RATE_QUARTER: base = base << 2;
        RATE_HALF: base = base << 1;
        RATE_DOUBLE: base = base >> 1;
        RATE_QUAD: base = base >> 2;
        default: ;
      endcase
      if (refresh_per_bank) base = base >> $clog2(num_banks);
      return base;
    endfunction

    // power-down waits until neither debt is positive; an increment of the last cycle may not
    // have reached the controller yet
    function void refresh_paid_up(longint slot, string text);
      if (!refresh_running) return;
      for (int pc = 0; pc < NUM_PC; pc++)
      rule(debt[pc] <= 0 || (debt[pc] == 1 && interval_count[pc] <= 2), slot, text, $sformatf(
           "entry with refresh debt %0d on PC%0d", debt[pc], pc));
    endfunction

    // the debts may rise while the SRE waits for the last refresh or PREA of its entry, for at
    // most max(E - 1, 4) slots after the entry found neither debt positive
    function longint sre_wait_slots();
      longint span;
      span = refresh_per_bank ? timing.trfcsb : timing.trfc;
      if (timing.trp > span) span = timing.trp;
      return (span - 1 > 4) ? span - 1 : 4;
    endfunction

    function void sre_paid_up(longint slot, string text);
      longint wait_slots;
      if (!refresh_running || !refresh_enable) return;
      wait_slots = sre_wait_slots();
      for (int pc = 0; pc < NUM_PC; pc++)
      rule(debt[pc] <= 0 || slot - last_paid <= wait_slots + 2, slot, text, $sformatf(
           "entry with refresh debt %0d on PC%0d, %0d slots after no debt was positive, wait at most %0d",
           debt[pc],
           pc,
           slot - last_paid,
           wait_slots
           ));
    endfunction

    function void refresh_paid(int pc, longint slot, string text);
      refresh_commands[pc]++;
      rule(refresh_running, slot, text, "refresh before init done");
      rule(refresh_stop_slot < 0 || slot < refresh_stop_slot, slot, text,
           "refresh two cycles after REF_EN was cleared");
      debt[pc]--;
      over_limit[pc] = 1'b0;
      // the controller's debt may already hold an increment that this model makes in the next cycle
      if (debt[pc] < -refresh_pull_in && !(interval_count[pc] + 2 >= interval_slots(temp_prev)))
        rule(1'b0, slot, text, $sformatf(
             "refresh pulled in past -%0d (debt %0d)", refresh_pull_in, debt[pc]));
    endfunction

    function void refresh_tick(longint slot, bit [TEMP_WIDTH-1:0] temp);
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (over_limit[pc]) begin
          rule(1'b0, slot, $sformatf("refresh PC%0d", pc), $sformatf(
               "refresh debt %0d past the postponement limit %0d", debt[pc], refresh_postpone));
          over_limit[pc] = 1'b0;
        end
      end
      if (!refresh_running || !refresh_enable || power == PWR_SELF_REF) begin
        temp_prev = temp;
        return;
      end
      // after an SRX the counters stay at zero until tXS has passed
      if (slot + longint'(NUM_SLOTS) - 1 < last_srx + timing.txs) begin
        temp_prev = temp;
        return;
      end
      if (debt[0] <= 0 && debt[1] <= 0) last_paid = slot;
      for (int pc = 0; pc < NUM_PC; pc++) begin
        interval_count[pc] += 2;
        if (interval_count[pc] >= interval_slots(temp_prev)) begin
          debt[pc]++;
          interval_count[pc] = 0;
          if (debt[pc] > max_debt_seen[pc]) max_debt_seen[pc] = debt[pc];
          // a refresh in the next cycle may already have been counted by the controller
          if (debt[pc] > refresh_postpone) over_limit[pc] = 1'b1;
        end
      end
      temp_prev = temp;
    endfunction

    // earliest-slot measurement of ACTs
    function void add_need(bit pc, int bank, int row, longint from_slot);
      tb_act_need_t need;
      need.pc = pc;
      need.bank = bank;
      need.row = row;
      need.from_slot = from_slot;
      needs.push_back(need);
    endfunction

    function bit fits_at(int pc, longint candidate, longint issue_slot);
      longint acts[$];
      foreach (history[i]) begin
        if (history[i].slot <= candidate || history[i].slot >= issue_slot) continue;
        if (history[i].slot == candidate + 1) return 1'b0;
        if (history[i].pc != pc) continue;
        if (history[i].cmd == ROW_ACT && history[i].slot < candidate + timing.trrd) return 1'b0;
        if (history[i].cmd == ROW_REFSB && history[i].slot < candidate + timing.trrefd) return 1'b0;
      end
      foreach (history[i])
      if (history[i].pc == pc && history[i].cmd == ROW_ACT && history[i].slot < issue_slot)
        acts.push_back(history[i].slot);
      acts.push_back(candidate);
      acts.sort();
      for (int i = 0; i + 4 < acts.size(); i++) if (acts[i+4] - acts[i] < timing.tfaw) return 1'b0;
      return 1'b1;
    endfunction

    function void act_issued(int pc, int bank, int row, longint slot);
      if (!measure_acts) return;
      foreach (needs[i]) begin
        if (needs[i].pc == pc && needs[i].bank == bank && needs[i].row == row) begin
          bit late;
          tb_late_act_t late_entry;
          late = 1'b0;
          foreach (needs[i].legal_slots[k]) begin
            if (needs[i].legal_slots[k] < slot && fits_at(pc, needs[i].legal_slots[k], slot)) begin
              late = 1'b1;
              late_entry = '{pc, bank, row, slot, needs[i].legal_slots[k], needs[i].from_slot};
              late_log.push_back(late_entry);
              if (late_acts < 10)
                $display(
                    "late ACT: PC%0d bank %0d row %0d issued in slot %0d, legal in slot %0d",
                    pc,
                    bank,
                    row,
                    slot,
                    needs[i].legal_slots[k]
                );
              break;
            end
          end
          measured_acts++;
          if (late) late_acts++;
          needs.delete(i);
          return;
        end
      end
    endfunction

    // slots in which a waiting ACT was allowed by every command before it
    function void note_legal(longint slot, thb_row_slot_t row_cmd);
      if (!measure_acts || row_cmd.cmd != ROW_NOP) return;
      if (power != PWR_ACTIVE || stopped) return;
      foreach (needs[i]) begin
        if (needs[i].from_slot > slot || open[needs[i].pc][needs[i].bank]) continue;
        if (earliest_act(needs[i].pc, needs[i].bank) <= slot && needs[i].legal_slots.size() < 64)
          needs[i].legal_slots.push_back(slot);
      end
    endfunction

    // one cycle as seen on the PHY request
    function void step(thb_phy_req_t req, thb_phy_rsp_t rsp, bit irq, longint unsigned cycle_index);
      longint slot0;
      slot0 = 2 * longint'(cycle_index);

      // device reset
      rule(!$isunknown(
           {req.dram_rst_n, req.cke, req.row[0].cmd, req.row[1].cmd, req.col[0].cmd, req.col[1].cmd}
           ), slot0, "PHY request", "unknown value on a control field");
      if (req.dram_rst_n !== 1'b1) begin
        if (dram_reset_prev || reset_low_since == NEVER) reset_low_since = longint'(cycle_index);
        rule(
            req.row[0].cmd == ROW_NOP && req.row[1].cmd == ROW_NOP &&
             req.col[0].cmd == COL_NOP && req.col[1].cmd == COL_NOP,
            slot0, "command", "command while dram_rst_n is low");
        rule(req.cke !== 1'b1, slot0, "CKE", "CKE high while dram_rst_n is low");
        if (dram_reset_prev) reset_all();
        dram_reset_prev = 1'b0;
        irq_prev = irq;
        return;
      end
      if (!dram_reset_prev) begin
        longint held;
        held = longint'(cycle_index) - (init_start > reset_low_since ? init_start : reset_low_since);
        rule(reset_low_since != NEVER, slot0, "dram_rst_n", "device reset never asserted");
        rule(
            init_start != NEVER && held >= reset_hold_cycles, slot0, "dram_rst_n release",
            $sformatf(
            "released %0d cycles after the init start, programmed hold %0d", held, reset_hold_cycles
            ));
        ready_since = NEVER;
      end
      dram_reset_prev = 1'b1;

      // CKE rise in the init sequence, then CKE follows the power state
      if (rsp.ready && ready_since == NEVER) ready_since = longint'(cycle_index);
      if (!cke_raised) begin
        if (req.cke) begin
          rule(ready_since != NEVER && longint'(cycle_index) - ready_since >= power_up_cycles,
               slot0, "CKE rise", $sformatf(
               "CKE raised %0d cycles after phy_ready, programmed %0d",
               longint'(cycle_index) - ready_since,
               power_up_cycles
               ));
          cke_raised = 1'b1;
          cke_rise_slot = slot0;
        end
      end else begin
        rule(req.cke == (power == PWR_ACTIVE), slot0, "CKE", $sformatf(
             "CKE %0d in power state %s", req.cke, power.name()));
      end

      // init is complete once both PREA and every enabled MRS have gone out
      if (!init_complete && prea_done[0] && prea_done[1]) begin
        bit all_written;
        all_written = 1'b1;
        for (int i = 0; i < NUM_MR; i++) if (mr_enable[i] && !mrs_written[i]) all_written = 1'b0;
        if (all_written) begin
          init_complete = 1'b1;
          refresh_armed = 1'b1;
        end
      end

      // refresh counters start with INIT_DONE, seen one cycle later on the registered irq
      if (refresh_armed && irq && !irq_prev) begin
        refresh_armed   = 1'b0;
        refresh_running = 1'b1;
        for (int pc = 0; pc < NUM_PC; pc++) begin
          debt[pc] = 0;
          interval_count[pc] = 2;
        end
      end
      irq_prev = irq;

      for (int s = 0; s < NUM_SLOTS; s++) begin
        longint slot;
        slot = slot0 + s;
        same_slot(req.row[s], req.col[s], slot);
        note_legal(slot, req.row[s]);
        if (req.row[s].cmd != ROW_NOP) row_command(req.row[s], slot);
        if (req.col[s].cmd != COL_NOP) col_command(req.col[s], slot);
      end
      refresh_tick(slot0, rsp.temp);
    endfunction
  endclass

  tb_rules rules = new();

endpackage
