// the bench mixes int and longint arithmetic freely
/* verilator lint_off WIDTH */
package tb_order_pkg;

  import thb_pkg::*;
  import tb_pkg::*;
  import tb_rules_pkg::*;

  // one line request as the scheduler of its pseudo-channel sees it
  class tb_line_request;
    int sequence_number;
    bit is_write;
    tb_burst burst;
    longint unsigned line;
    tb_location_t location;
    bit [ATOMS_PER_LINE-1:0] atoms;
    bit [ATOMS_PER_LINE-1:0] issued;
    bit [ATOMS_PER_LINE-1:0] full_atoms;
    bit [ATOMS_PER_LINE-1:0] rmw_issued;
    int beat;
    longint unsigned accepted;
    longint first_slot = -1;
    longint last_slot = -1;
    longint rmw_slot = -1;
    longint entry_low = -1;
    longint entry_high = -1;
    bit forwarded;
    bit done;
    longint ready_since = -1;
    longint act_allowed_since = -1;
  endclass

  // a command to the watched bank
  class tb_bank_event;
    longint slot;
    bit is_column;
    thb_row_cmd_e row_cmd;
    thb_col_cmd_e col_cmd;
    int row;
    tb_line_request request;
    bit first;
  endclass

  // Difference between the pseudo-channels over runs of cycles in which both offer an allowed
  // command on one bus. Every window inside a run must keep the counts within one.
  class tb_turn_tracker;
    string bus;
    bit in_run;
    int difference;
    int run_min;
    int run_max;
    longint run_length;
    longint longest_run;
    longint cycles_held;
    int worst;
    int reports;

    function new(string name);
      bus = name;
      clear();
    endfunction

    function void clear();
      in_run = 1'b0;
      longest_run = 0;
      cycles_held = 0;
      worst = 0;
      reports = 0;
    endfunction

    function void step(bit held, int placed0, int placed1, longint cycle_index);
      if (!held) begin
        in_run = 1'b0;
        return;
      end
      if (!in_run) begin
        in_run = 1'b1;
        difference = 0;
        run_min = 0;
        run_max = 0;
        run_length = 0;
      end
      cycles_held++;
      run_length++;
      if (run_length > longest_run) longest_run = run_length;
      difference += placed0 - placed1;
      if (difference < run_min) run_min = difference;
      if (difference > run_max) run_max = difference;
      if (run_max - run_min > worst) begin
        worst = run_max - run_min;
        if (worst > 1 && reports < 4) begin
          reports++;
          fail_check($sformatf(
                     "cycle %0d: %s commands of PC0 and PC1 differ by %0d within %0d cycles in which both offered an allowed command",
                     cycle_index,
                     bus,
                     worst,
                     run_length
                     ));
        end
      end
    endfunction
  endclass

  // Line requests of the bench's AXI traffic, followed to the column commands on the PHY. Used
  // by tests whose bursts have one beat per line and no error responses.
  class tb_order_monitor;
    bit enabled;
    bit exact_once;
    int sequence_count;
    tb_line_request reads[NUM_PC][$];
    tb_line_request writes[NUM_PC][$];
    tb_line_request started[NUM_PC];
    int open_row[NUM_PC][BANK_LIMIT];
    bit open[NUM_PC][BANK_LIMIT];
    longint open_since[NUM_PC][BANK_LIMIT];

    // selection order
    int age_limit = 256;
    int window = 13;
    bit order_check = 1'b0;
    tb_line_request firsts_now[$];
    tb_line_request line_writes[longint unsigned][$];
    longint last_act_cycle[NUM_PC][BANK_LIMIT];

    // statistics and case coverage
    longint unsigned first_commands;
    longint unsigned read_firsts;
    longint unsigned passed_over;
    longint unsigned contested;
    longint unsigned acts_checked;
    longint unsigned acts_passed_over;
    longint unsigned forwarded;
    longint unsigned back_to_back;
    longint last_column_cycle[NUM_PC];
    tb_line_request forwarded_reads[$];
    longint write_slots[longint unsigned][$];

    // every request while enabled, and the reads by line and by burst, to settle forwards
    tb_line_request requests[NUM_PC][$];
    tb_line_request line_reads[longint unsigned][$];
    tb_line_request burst_reads[tb_burst][$];
    longint unsigned charges_moved;
    longint unsigned reads_unexplained;

    // pseudo-channel turns, with the offers set by the bench
    bit turns_on;
    bit act_offer[NUM_PC];
    bit column_offer[NUM_PC];
    tb_turn_tracker turns[2];

    // commands to one bank, for the age cap test
    int watch_pc = -1;
    int watch_bank = -1;
    tb_bank_event bank_log[$];

    function new();
      turns[0] = new("ACT");
      turns[1] = new("column");
      clear();
      close_all();
    endfunction

    function void close_all();
      for (int pc = 0; pc < NUM_PC; pc++) begin
        for (int bank = 0; bank < BANK_LIMIT; bank++) begin
          open[pc][bank] = 1'b0;
          open_row[pc][bank] = -1;
          open_since[pc][bank] = 0;
        end
      end
    endfunction

    function void clear();
      for (int pc = 0; pc < NUM_PC; pc++) begin
        reads[pc].delete();
        writes[pc].delete();
        started[pc] = null;
      end
      firsts_now.delete();
      bank_log.delete();
      turns_on = 1'b0;
      if (turns[0] != null) begin
        turns[0].clear();
        turns[1].clear();
      end
      sequence_count = 0;
      first_commands = 0;
      read_firsts = 0;
      passed_over = 0;
      contested = 0;
      acts_checked = 0;
      acts_passed_over = 0;
      for (int pc = 0; pc < NUM_PC; pc++)
      for (int bank = 0; bank < BANK_LIMIT; bank++) last_act_cycle[pc][bank] = -1;
      forwarded = 0;
      forwarded_reads.delete();
      back_to_back = 0;
      for (int pc = 0; pc < NUM_PC; pc++) last_column_cycle[pc] = -2;
      write_slots.delete();
      line_writes.delete();
      for (int pc = 0; pc < NUM_PC; pc++) requests[pc].delete();
      line_reads.delete();
      burst_reads.delete();
      charges_moved = 0;
      reads_unexplained = 0;
    endfunction

    // P of the selection order: the pipeline and the longest wait in the candidate register
    function void start(int age_cap, bit check = 1'b1, bit exact = 1'b1);
      int longest;
      clear();
      enabled = 1'b1;
      exact_once = exact;
      order_check = check;
      age_limit = age_cap;
      longest = timing.trcd;
      if (timing.trtw > longest) longest = timing.trtw;
      if (timing.wl + 2 + timing.twtr > longest) longest = timing.wl + 2 + timing.twtr;
      window = 6 + (longest + 1) / 2;
    endfunction

    function bit [ATOMS_PER_LINE-1:0] beat_atoms(tb_burst burst, int beat);
      int low;
      int high;
      bit [ATOMS_PER_LINE-1:0] atoms;
      burst.lanes(beat, low, high);
      atoms = '0;
      for (int lane = low; lane <= high; lane++) begin
        if (!burst.is_write || burst.strb[beat][lane])
          atoms[lane/(LINE_BYTES/ATOMS_PER_LINE)] = 1'b1;
      end
      return atoms;
    endfunction

    // atoms of a write beat with every byte strobed
    function bit [ATOMS_PER_LINE-1:0] beat_full_atoms(tb_burst burst, int beat);
      bit [ATOMS_PER_LINE-1:0] atoms;
      int atom_bytes;
      atom_bytes = LINE_BYTES / ATOMS_PER_LINE;
      atoms = '0;
      if (!burst.is_write) return atoms;
      for (int atom = 0; atom < ATOMS_PER_LINE; atom++) begin
        atoms[atom] = 1'b1;
        for (int lane = atom * atom_bytes; lane < (atom + 1) * atom_bytes; lane++)
        if (!burst.strb[beat][lane]) atoms[atom] = 1'b0;
      end
      return atoms;
    endfunction

    function void accepted(tb_burst burst, longint unsigned now);
      if (!enabled || burst.expect_resp != RESP_OKAY) return;
      for (int beat = 0; beat <= burst.len; beat++) begin
        tb_line_request request;
        request = new();
        request.sequence_number = sequence_count++;
        request.is_write = burst.is_write;
        request.burst = burst;
        request.line = longint'(burst.beat_address(beat)) >> LINE_OFFSET_WIDTH;
        request.location = decode_line(request.line);
        request.atoms = beat_atoms(burst, beat);
        request.full_atoms = beat_full_atoms(burst, beat);
        request.issued = '0;
        request.rmw_issued = '0;
        request.beat = beat;
        request.accepted = now;
        if (request.atoms == '0) continue;
        requests[request.location.pc].push_back(request);
        if (burst.is_write) line_writes[request.line].push_back(request);
        if (burst.is_write) writes[request.location.pc].push_back(request);
        else begin
          reads[request.location.pc].push_back(request);
          line_reads[request.line].push_back(request);
          burst_reads[burst].push_back(request);
        end
      end
    endfunction

    // A read is forwarded only from a write to its line that is full for every atom it needs
    // and still pending when the read enters. The entry is not seen at the ports, so any such
    // write that had not issued its last WR by the AR handshake may be the one. The strict form
    // also needs the write to have entered by the earliest entry of the read, so its W handshake
    // must come no later than the cycle after the AR handshake.
    function bit may_forward(tb_line_request request, bit strict = 1'b0);
      if (!line_writes.exists(request.line)) return 1'b0;
      foreach (line_writes[request.line][i]) begin
        tb_line_request write_request;
        write_request = line_writes[request.line][i];
        if ((write_request.full_atoms & request.atoms) != request.atoms) continue;
        if (strict && write_request.burst.w_cycles.size() > write_request.beat &&
            write_request.burst.w_cycles[write_request.beat] > request.accepted + 1)
          continue;
        if (write_request.last_slot < 0 || write_request.last_slot >= 2 * longint'(request.accepted))
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // the read is in the queue of waiting reads exactly while it has commands to come
    function void refile(tb_line_request request);
      int pc;
      int index;
      pc = request.location.pc;
      index = -1;
      foreach (reads[pc][i]) if (reads[pc][i] == request) index = i;
      if (request.done || request.forwarded || request.issued == request.atoms) begin
        if (index >= 0) reads[pc].delete(index);
      end else if (index < 0) begin
        index = reads[pc].size();
        foreach (reads[pc][i])
        if (reads[pc][i].sequence_number > request.sequence_number && index == reads[pc].size())
          index = i;
        reads[pc].insert(index, request);
      end
    endfunction

    // the RDs charged to a forwarded read belong to another read of its line
    function void move_charge(tb_line_request from, tb_line_request to);
      int pc;
      pc = from.location.pc;
      to.issued = from.issued;
      to.first_slot = from.first_slot;
      to.last_slot = from.last_slot;
      if (from.last_slot > to.burst.last_column_slot) to.burst.last_column_slot = from.last_slot;
      if (started[pc] == from) started[pc] = to;
      from.issued = '0;
      from.first_slot = -1;
      from.last_slot = -1;
      charges_moved++;
      refile(from);
      refile(to);
    endfunction

    function void mark_forwarded(tb_line_request request);
      if (request.forwarded) return;
      request.forwarded = 1'b1;
      forwarded++;
      forwarded_reads.push_back(request);
      refile(request);
    endfunction

    function void unexplained(tb_line_request request, string why);
      reads_unexplained++;
      if (!exact_once && reads_unexplained <= 4)
        $display(
            "read of line %h (request %0d, AR cycle %0d, first RD slot %0d, last %0d) %s",
            request.line,
            request.sequence_number,
            request.accepted,
            request.first_slot,
            request.last_slot,
            why
        );
      if (exact_once)
        fail_check($sformatf(
                   "read of line %h (request %0d, AR cycle %0d) %s",
                   request.line,
                   request.sequence_number,
                   request.accepted,
                   why
                   ));
    endfunction

    // The reads of a line take their RDs in order, and a forwarded read takes none. When the
    // monitor finds that a read was forwarded after all, the RDs from it on move one read younger
    // along the line, up to the first read that had none.
    function bit shift_younger(tb_line_request forwarded_read);
      tb_line_request chain[$];
      bit found;
      chain.push_back(forwarded_read);
      found = 1'b0;
      foreach (line_reads[forwarded_read.line][i]) begin
        tb_line_request other;
        other = line_reads[forwarded_read.line][i];
        if (found || other.sequence_number <= forwarded_read.sequence_number || other.forwarded ||
            other.atoms != forwarded_read.atoms)
          continue;
        if (chain[$].first_slot < 2 * longint'(other.accepted)) return 1'b0;
        chain.push_back(other);
        if (other.issued == '0) found = 1'b1;
      end
      if (!found) return 1'b0;
      for (int k = chain.size() - 1; k > 0; k--) move_charge(chain[k-1], chain[k]);
      mark_forwarded(forwarded_read);
      return 1'b1;
    endfunction

    // the nearest older read of the line that may have been forwarded, with the RDs after it
    function bit shift_from_older(tb_line_request request);
      for (int strict = 1; strict >= 0; strict--) begin
        tb_line_request source;
        source = null;
        for (int i = line_reads[request.line].size() - 1; i >= 0 && source == null; i--) begin
          tb_line_request other;
          other = line_reads[request.line][i];
          if (other.sequence_number >= request.sequence_number || other.forwarded ||
              other.atoms != request.atoms)
            continue;
          if (other.issued == '0) return 1'b0;
          if (may_forward(other, 1'(strict))) source = other;
        end
        if (source != null) return shift_younger(source);
      end
      return 1'b0;
    endfunction

    // a read that returned before the data of its last RD could reach the PHY
    function bit too_early(tb_line_request request, longint unsigned now);
      return request.issued != '0 && request.last_slot >= 0 &&
          request.last_slot + timing.rl > 2 * longint'(now) + 1;
    endfunction

    // When a read burst completes, each of its lines either had its own RDs or was forwarded.
    // A line whose RDs are missing or too late for its data owns the RDs of an older read of its
    // line that was forwarded, or was forwarded itself. Where both are possible, the read whose
    // write was handshaken in time is taken as the forwarded one.
    function void read_done(tb_burst burst, longint unsigned now = 0);
      if (!enabled || !burst_reads.exists(burst)) return;
      foreach (burst_reads[burst][k]) begin
        tb_line_request request;
        request = burst_reads[burst][k];
        if (too_early(request, now) || request.issued == '0) begin
          if (may_forward(request, 1'b1)) begin
            if (request.issued != '0) void'(shift_younger(request));
          end else void'(shift_from_older(request));
          if (too_early(request, now) && may_forward(request)) void'(shift_younger(request));
          if (request.issued == '0 && may_forward(request)) mark_forwarded(request);
          if (too_early(request, now))
            unexplained(request, "returned before the data of its RD could reach the PHY");
          else if (request.issued == '0 && !request.forwarded)
            unexplained(request, "completed without a RD and without a full write to forward from");
        end
        request.done = 1'b1;
        refile(request);
      end
      burst_reads.delete(burst);
    endfunction

    // a write is ordered ahead of a read when its B handshake came before the read's AR
    function bit ahead_of(tb_line_request write_request, tb_line_request read_request);
      return write_request.burst.responded &&
          write_request.burst.t_response < read_request.accepted;
    endfunction

    function tb_line_request match(bit is_write, int pc, int bank, int row, int atom_col,
                                   output int index);
      int count;
      count = is_write ? writes[pc].size() : reads[pc].size();
      index = -1;
      for (int i = 0; i < count; i++) begin
        tb_line_request request;
        request = is_write ? writes[pc][i] : reads[pc][i];
        if (request.location.bank == bank && request.location.row == row &&
            request.location.col == atom_col / 2 && request.atoms[atom_col%2] &&
            !request.issued[atom_col%2]) begin
          index = i;
          return request;
        end
      end
      return null;
    endfunction

    // In ECC mode the RMW read of a partial write issues ahead of its WRs. It is the write's
    // when the write is older than the read that would otherwise take the RD.
    function bit rmw_read(int pc, int bank, int row, int atom_col, tb_line_request read_request,
                          longint slot);
      foreach (writes[pc][i]) begin
        tb_line_request write_request;
        write_request = writes[pc][i];
        if (write_request.location.bank != bank || write_request.location.row != row ||
            write_request.location.col != atom_col / 2)
          continue;
        if (!write_request.atoms[atom_col%2] || write_request.full_atoms[atom_col%2] ||
            write_request.rmw_issued[atom_col%2] || write_request.issued != '0)
          continue;
        if (read_request != null && read_request.sequence_number < write_request.sequence_number)
          return 1'b0;
        write_request.rmw_issued[atom_col%2] = 1'b1;
        if (write_request.rmw_slot < 0) write_request.rmw_slot = slot;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // an older read of the line that has not finished
    function bit line_pending(int pc, tb_line_request request);
      for (int i = 0; i < reads[pc].size(); i++) begin
        if (reads[pc][i].line == request.line &&
            reads[pc][i].sequence_number < request.sequence_number)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // The entry order of a read and a write is not seen at the ports, so a read whose line has
    // a write pending, or finished since the read's AR, may wait for it or be forwarded from it.
    function bit line_write_near(tb_line_request request);
      if (!line_writes.exists(request.line)) return 1'b0;
      for (int i = 0; i < line_writes[request.line].size(); i++) begin
        tb_line_request write_request;
        write_request = line_writes[request.line][i];
        if (write_request.last_slot < 0 || write_request.last_slot >= 2 * longint'(request.accepted))
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // An older request of the bank that may be aged may own it. A request enters 2 or more
    // cycles after its AR and 1 or more after its W, so its AXI handshake bounds its age.
    function bit bank_owned(int pc, tb_line_request request, longint cycle_index);
      int bank;
      bank = request.location.bank;
      for (int i = 0; i < reads[pc].size(); i++) begin
        if (reads[pc][i].location.bank == bank &&
            reads[pc][i].sequence_number < request.sequence_number &&
            longint'(reads[pc][i].accepted + age_limit) <= cycle_index)
          return 1'b1;
      end
      for (int i = 0; i < writes[pc].size(); i++) begin
        if (writes[pc][i].location.bank == bank &&
            longint'(writes[pc][i].accepted + age_limit) <= cycle_index)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // aged requests in different banks do not order each other
    function bit may_be_aged(tb_line_request request, longint cycle_index);
      return longint'(request.accepted + age_limit) <= cycle_index;
    endfunction

    // ready as the selection order defines it, given the commands up to this cycle
    function bit ready_read(int pc, tb_line_request request, longint cycle_index);
      int bank;
      bank = request.location.bank;
      if (request.issued != '0 || !open[pc][bank] || open_row[pc][bank] != request.location.row)
        return 1'b0;
      if (open_since[pc][bank] > 2 * cycle_index) return 1'b0;
      if (line_pending(pc, request) || line_write_near(request)) return 1'b0;
      if (refresh_enable && rules.debt[pc] >= refresh_postpone - 1) return 1'b0;
      return !bank_owned(pc, request, cycle_index);
    endfunction

    // earliest slot of an ACT to the bank by its bank rules alone
    function longint bank_act_slot(int pc, int bank);
      longint earliest;
      earliest = rules.closed_at[pc][bank] + timing.trp;
      if (rules.last_act[pc][bank] + timing.trc > earliest)
        earliest = rules.last_act[pc][bank] + timing.trc;
      if (rules.last_refsb[pc][bank] + timing.trfcsb > earliest)
        earliest = rules.last_refsb[pc][bank] + timing.trfcsb;
      if (rules.last_ref[pc] + timing.trfc > earliest) earliest = rules.last_ref[pc] + timing.trfc;
      return earliest;
    endfunction

    // a read whose bank is closed and allows an ACT by its bank rules in this cycle
    function bit act_allowed(int pc, tb_line_request request, longint cycle_index);
      int bank;
      bank = request.location.bank;
      if (request.issued != '0 || open[pc][bank]) return 1'b0;
      return bank_act_slot(pc, bank) <= 2 * cycle_index + 1;
    endfunction

    // An ACT serves the oldest read of its row. An older read whose bank allowed an ACT for the
    // whole window must have had an ACT to its bank in the window first.
    function void check_act(int pc, int bank, int row, longint cycle_index);
      tb_line_request served;
      longint span;
      if (refresh_enable && rules.debt[pc] >= refresh_postpone - 1) return;
      for (int i = 0; i < writes[pc].size(); i++) begin
        if (writes[pc][i].location.bank == bank && writes[pc][i].location.row == row) return;
      end
      served = null;
      for (int i = 0; i < reads[pc].size() && served == null; i++) begin
        if (reads[pc][i].issued == '0 && reads[pc][i].location.bank == bank &&
            reads[pc][i].location.row == row)
          served = reads[pc][i];
      end
      if (served == null) return;
      acts_checked++;
      span = window + (timing.tfaw + 1) / 2;
      for (int i = 0; i < reads[pc].size(); i++) begin
        tb_line_request older;
        older = reads[pc][i];
        if (older.sequence_number >= served.sequence_number) break;
        if (older.act_allowed_since < 0 || older.act_allowed_since > cycle_index - span) continue;
        if (last_act_cycle[pc][older.location.bank] >= cycle_index - span) continue;
        if (bank_owned(pc, older, cycle_index) || line_write_near(older)) continue;
        if (may_be_aged(older, cycle_index) && may_be_aged(served, cycle_index)) continue;
        acts_passed_over++;
        if (order_check)
          fail_check($sformatf(
                     "cycle %0d PC%0d: ACT to bank %0d row %0d for read of line %h (request %0d, AR cycle %0d) ahead of the older read of line %h (request %0d, AR cycle %0d), whose bank allowed an ACT since cycle %0d",
                     cycle_index,
                     pc,
                     bank,
                     row,
                     served.line,
                     served.sequence_number,
                     served.accepted,
                     older.line,
                     older.sequence_number,
                     older.accepted,
                     older.act_allowed_since
                     ));
        return;
      end
      if (order_check) pass_check();
    endfunction

    function void update_ready(longint cycle_index);
      for (int pc = 0; pc < NUM_PC; pc++) begin
        for (int i = 0; i < reads[pc].size(); i++) begin
          if (!act_allowed(pc, reads[pc][i], cycle_index)) reads[pc][i].act_allowed_since = -1;
          else if (reads[pc][i].act_allowed_since < 0) reads[pc][i].act_allowed_since = cycle_index;
          if (!ready_read(pc, reads[pc][i], cycle_index)) reads[pc][i].ready_since = -1;
          else if (reads[pc][i].ready_since < 0) reads[pc][i].ready_since = cycle_index;
        end
      end
    endfunction

    // an older read that was ready for the whole window issues first
    function void check_order(tb_line_request chosen, longint cycle_index);
      int pc;
      tb_line_request skipped;
      bit others_ready;
      pc = chosen.location.pc;
      skipped = null;
      others_ready = 1'b0;
      for (int i = 0; i < reads[pc].size(); i++) begin
        tb_line_request other;
        other = reads[pc][i];
        if (other == chosen || other.ready_since < 0) continue;
        others_ready = 1'b1;
        if (other.sequence_number < chosen.sequence_number &&
            other.ready_since <= cycle_index - window && skipped == null &&
            !(may_be_aged(
                other, cycle_index
            ) && may_be_aged(
                chosen, cycle_index
            )))
          skipped = other;
      end
      if (others_ready) contested++;
      if (skipped == null) begin
        if (order_check) pass_check();
        return;
      end
      passed_over++;
      if (order_check)
        fail_check($sformatf(
                   "cycle %0d PC%0d: read of line %h (request %0d, AR cycle %0d) issued ahead of the older read of line %h (request %0d, AR cycle %0d), ready since cycle %0d",
                   cycle_index,
                   pc,
                   chosen.line,
                   chosen.sequence_number,
                   chosen.accepted,
                   skipped.line,
                   skipped.sequence_number,
                   skipped.accepted,
                   skipped.ready_since
                   ));
    endfunction

    function void column(thb_col_slot_t cmd, longint slot);
      int pc;
      int bank;
      int row;
      int index;
      bit is_write;
      tb_line_request request;
      pc   = int'(cmd.pc);
      bank = int'(cmd.bank);
      row  = open_row[pc][bank];
      if (slot / 2 == last_column_cycle[pc] + 1) back_to_back++;
      last_column_cycle[pc] = slot / 2;
      is_write = cmd.cmd inside {COL_WR, COL_WRA};
      request = match(is_write, pc, bank, row, int'(cmd.col), index);
      if (!is_write && ecc_mode && rmw_read(pc, bank, row, int'(cmd.col), request, slot)) return;
      if (request == null) begin
        if (exact_once)
          fail_check($sformatf(
                     "slot %0d %s PC%0d bank %0d row %0d col %0d: no line request waits for it",
                     slot,
                     cmd.cmd.name(),
                     pc,
                     bank,
                     row,
                     cmd.col
                     ));
        started[pc] = null;
        return;
      end

      // a line's commands go out on consecutive column turns of its PC
      expect_true(started[pc] == null || started[pc] == request, $sformatf(
                  "slot %0d PC%0d: a command of line %h between the commands of line %h",
                  slot,
                  pc,
                  request.line,
                  started[pc] == null ? 0 : started[pc].line
                  ));

      if (pc == watch_pc && bank == watch_bank) begin
        tb_bank_event event_entry;
        event_entry = new();
        event_entry.slot = slot;
        event_entry.is_column = 1'b1;
        event_entry.col_cmd = cmd.cmd;
        event_entry.row = row;
        event_entry.request = request;
        event_entry.first = (request.issued == '0);
        bank_log.push_back(event_entry);
      end

      if (request.issued == '0) begin
        first_commands++;
        request.first_slot = slot;

        // a read never issues ahead of a write that was ordered before it
        if (!is_write) begin
          read_firsts++;
          for (int i = 0; i < writes[pc].size(); i++) begin
            if (writes[pc][i].line == request.line && ahead_of(writes[pc][i], request))
              fail_check($sformatf(
                         "slot %0d PC%0d: read of line %h issued before the write it follows (AW cycle %0d, B cycle %0d, AR cycle %0d)",
                         slot,
                         pc,
                         request.line,
                         writes[pc][i].accepted,
                         writes[pc][i].burst.t_response,
                         request.accepted
                         ));
            else pass_check();
          end
          firsts_now.push_back(request);
        end
      end
      request.issued[int'(cmd.col)%2] = 1'b1;
      if (is_write) write_slots[request.line].push_back(slot);
      if (request.issued == request.atoms) begin
        request.last_slot = slot;
        request.burst.last_column_slot = slot;
        started[pc] = null;
        if (is_write) writes[pc].delete(index);
        else reads[pc].delete(index);
      end else started[pc] = request;
    endfunction

    // bank state is followed from the device reset on, requests only while enabled
    function void step(thb_phy_req_t req, longint unsigned cycle_index);
      bit act_held;
      bit column_held;
      int acts[NUM_PC];
      int columns[NUM_PC];
      if (req.dram_rst_n !== 1'b1) begin
        close_all();
        return;
      end

      // offers of the cycle in which this cycle's commands were placed
      act_held = act_offer[0] && act_offer[1];
      column_held = column_offer[0] && column_offer[1];
      for (int pc = 0; pc < NUM_PC; pc++) begin
        acts[pc] = 0;
        columns[pc] = 0;
      end

      for (int s = 0; s < NUM_SLOTS; s++) begin
        longint slot;
        slot = 2 * longint'(cycle_index) + s;
        if (enabled && req.row[s].cmd inside {ROW_ACT, ROW_PRE, ROW_PREA} &&
            int'(req.row[s].pc) == watch_pc &&
            (req.row[s].cmd == ROW_PREA || int'(req.row[s].bank) == watch_bank)) begin
          tb_bank_event event_entry;
          event_entry = new();
          event_entry.slot = slot;
          event_entry.is_column = 1'b0;
          event_entry.row_cmd = req.row[s].cmd;
          event_entry.row = (req.row[s].cmd == ROW_ACT) ? int'(req.row[s].row) :
              open_row[watch_pc][watch_bank];
          event_entry.request = null;
          bank_log.push_back(event_entry);
        end
        if (req.row[s].cmd == ROW_ACT) acts[req.row[s].pc]++;
        if (req.col[s].cmd inside {COL_RD, COL_RDA, COL_WR, COL_WRA}) columns[req.col[s].pc]++;
        case (req.row[s].cmd)
          ROW_ACT: begin
            if (enabled)
              check_act(int'(req.row[s].pc), int'(req.row[s].bank), int'(req.row[s].row),
                        longint'(cycle_index));
            last_act_cycle[req.row[s].pc][req.row[s].bank] = longint'(cycle_index);
            open[req.row[s].pc][req.row[s].bank] = 1'b1;
            open_row[req.row[s].pc][req.row[s].bank] = int'(req.row[s].row);
            open_since[req.row[s].pc][req.row[s].bank] = slot + timing.trcd;
          end
          ROW_PRE:  open[req.row[s].pc][req.row[s].bank] = 1'b0;
          ROW_PREA: for (int b = 0; b < BANK_LIMIT; b++) open[req.row[s].pc][b] = 1'b0;
          default:  ;
        endcase
        if (req.col[s].cmd inside {COL_RD, COL_RDA, COL_WR, COL_WRA}) begin
          if (enabled) column(req.col[s], slot);
          if (req.col[s].cmd inside {COL_RDA, COL_WRA}) open[req.col[s].pc][req.col[s].bank] = 1'b0;
        end
      end
      if (enabled && turns_on) begin
        turns[0].step(act_held, acts[0], acts[1], longint'(cycle_index));
        turns[1].step(column_held, columns[0], columns[1], longint'(cycle_index));
      end
      if (enabled) begin
        update_ready(longint'(cycle_index));
        foreach (firsts_now[i]) check_order(firsts_now[i], longint'(cycle_index));
        firsts_now.delete();
      end
    endfunction

    // forwarded reads whose line saw a WR within a few cycles after the AR handshake
    function int forwarded_at_issue(int cycles);
      int count;
      count = 0;
      foreach (forwarded_reads[i]) begin
        longint unsigned line;
        longint from_slot;
        line = forwarded_reads[i].line;
        from_slot = 2 * longint'(forwarded_reads[i].accepted);
        if (!write_slots.exists(line)) continue;
        for (int k = 0; k < write_slots[line].size(); k++) begin
          if (write_slots[line][k] >= from_slot && write_slots[line][k] <= from_slot + 2 * cycles)
          begin
            count++;
            break;
          end
        end
      end
      return count;
    endfunction

    // every request has issued or was forwarded
    function void finish();
      int left;
      if (!enabled) return;
      left = 0;
      for (int pc = 0; pc < NUM_PC; pc++) left += writes[pc].size();
      expect_true(left == 0, $sformatf("%0d write line requests never issued", left));
      $display(
          "line order: %0d first column commands, %0d of reads, %0d with another read ready, %0d reads forwarded, %0d older ready reads passed over, %0d ACTs checked, %0d passed over",
          first_commands, read_firsts, contested, forwarded, passed_over, acts_checked,
          acts_passed_over);
    endfunction
  endclass

  tb_order_monitor order = new();

endpackage
