// response-time and age cap bounds, review cases DR-19 to DR-26, the stress run and the SRE wait

// response time of the AXI port
typedef struct {
  tb_burst burst;
  int beats;
  longint start;
  longint finish;
  int seen;
} response_record_t;

response_record_t read_active[$];
response_record_t read_finished[$];
response_record_t write_active[$];
response_record_t write_finished[$];
tb_line_request read_lines[$];
tb_burst writes_waiting_seen[$];
tb_burst w_head_seen;
bit response_watch_on = 1'b0;
longint refresh_slots[NUM_PC][$];
int refresh_banks[NUM_PC][$];

function void clear_responses();
  read_active.delete();
  read_finished.delete();
  write_active.delete();
  write_finished.delete();
  read_lines.delete();
  writes_waiting_seen.delete();
  w_head_seen = null;
  for (int pc = 0; pc < NUM_PC; pc++) begin
    refresh_slots[pc].delete();
    refresh_banks[pc].delete();
  end
endfunction

// one sample a cycle, taken at the falling edge after the handshakes of cycle now
function void sample_responses(longint now);
  int owed;

  // a read burst accepted in this cycle owes its beats and those still owed to older bursts
  foreach (model.reads_by_id[id]) begin
    foreach (model.reads_by_id[id][k]) begin
      tb_burst burst;
      response_record_t record;
      burst = model.reads_by_id[id][k];
      if (longint'(burst.t_request) != now || burst.beats_seen != 0) continue;
      owed = 0;
      foreach (read_active[i]) owed += int'(read_active[i].burst.len) + 1 - read_active[i].seen;
      record.burst  = burst;
      record.beats  = owed + int'(burst.len) + 1;
      record.start  = now;
      record.finish = -1;
      record.seen   = 0;
      read_active.push_back(record);
    end
  end
  for (int i = read_active.size() - 1; i >= 0; i--) begin
    if (read_active[i].burst.beats_seen > int'(read_active[i].burst.len)) begin
      read_active[i].finish = now;
      read_finished.push_back(read_active[i]);
      read_active.delete(i);
    end else read_active[i].seen = read_active[i].burst.beats_seen;
  end

  // line requests, for the delay D of their reads
  for (int pc = 0; pc < NUM_PC; pc++) begin
    foreach (order.reads[pc][i]) begin
      if (longint'(order.reads[pc][i].accepted) == now) read_lines.push_back(order.reads[pc][i]);
    end
  end

  // the last W handshake of a burst starts its count
  if (w_head_seen != null && (w_queue.size() == 0 || w_queue[0] != w_head_seen)) begin
    response_record_t record;
    owed = 0;
    foreach (writes_waiting_seen[i]) begin
      if (writes_waiting_seen[i] == w_head_seen) break;
      owed += int'(writes_waiting_seen[i].len) + 1;
    end
    record.burst  = w_head_seen;
    record.beats  = owed + int'(w_head_seen.len) + 1;
    record.start  = now;
    record.finish = -1;
    record.seen   = 0;
    write_active.push_back(record);
  end
  w_head_seen = (w_queue.size() != 0) ? w_queue[0] : null;
  for (int i = write_active.size() - 1; i >= 0; i--) begin
    if (write_active[i].burst.responded) begin
      write_active[i].finish = longint'(write_active[i].burst.t_response);
      write_finished.push_back(write_active[i]);
      write_active.delete(i);
    end
  end
  writes_waiting_seen = model.writes_in_order;

  // refresh commands of each PC, by slot
  for (int s = 0; s < NUM_SLOTS; s++) begin
    thb_row_slot_t command;
    command = vif.phy_req.row[s];
    if (command.cmd inside {ROW_REF, ROW_REFSB}) begin
      refresh_slots[command.pc].push_back(2 * (now + 1) + s);
      refresh_banks[command.pc].push_back((command.cmd == ROW_REFSB) ? int'(command.bank) : -1);
    end
  end
endfunction

task watch_responses();
  while (response_watch_on) begin
    @(negedge vif.clk);
    sample_responses(longint'(cycle) - 1);
  end
endtask

function void start_response_watch();
  clear_responses();
  if (response_watch_on) return;
  response_watch_on = 1'b1;
  fork
    watch_responses();
  join_none
endfunction

// A line arrives in the front end after the PHY cycle of its second slot word, the capture and
// the ECC decode. D is the longest arrival of any line counted from two cycles after its AR
// handshake, which is no earlier than the cycle in which the scheduler took the request.
// Forwarded lines have no RD and arrive from the write data buffer.
function int read_line_delay();
  int delay;
  tb_line_request worst_line;
  delay = 0;
  worst_line = null;
  foreach (read_lines[i]) begin
    longint arrival;
    if (read_lines[i].last_slot < 0) continue;
    arrival = (read_lines[i].last_slot + timing.rl + 1) / 2 + 3;
    if (arrival - longint'(read_lines[i].burst.t_request) - 2 > delay) begin
      delay = int'(arrival - longint'(read_lines[i].burst.t_request) - 2);
      worst_line = read_lines[i];
    end
  end
  if (worst_line != null)
    $display(
        "longest read line: line %h of PC%0d bank %0d row %0d, AR cycle %0d, first RD cycle %0d",
        worst_line.line,
        worst_line.location.pc,
        worst_line.location.bank,
        worst_line.location.row,
        worst_line.burst.t_request,
        worst_line.first_slot / 2
    );
  return delay;
endfunction

// Last R beat within 13 + D + 4n of the AR handshake, B within 6 + 4n of the last W handshake.
// The read constant is the one of the specification in which the ROB returns ready lines oldest
// first.
task check_response_times(string what, bit check_writes = 1'b1);
  int delay;
  int late_reads;
  int late_writes;
  longint worst_read;
  longint worst_write;
  int worst_index;
  longint longest_read;
  repeat (4) @(negedge vif.clk);
  worst_index = -1;
  longest_read = 0;
  delay = read_line_delay();
  late_reads = 0;
  late_writes = 0;
  worst_read = -1000000;
  worst_write = -1000000;
  foreach (read_finished[i]) begin
    longint taken;
    longint bound;
    taken = read_finished[i].finish - read_finished[i].start;
    bound = 13 + delay + 4 * read_finished[i].beats;
    if (taken > longest_read) longest_read = taken;
    if (taken - bound > worst_read) begin
      worst_read  = taken - bound;
      worst_index = i;
    end
    if (taken > bound) begin
      late_reads++;
      if (late_reads <= 4)
        $display(
            "%s: read ID %0h addr %h, AR cycle %0d, last R beat %0d cycles later, bound %0d (D %0d, n %0d)",
            what,
            read_finished[i].burst.id,
            read_finished[i].burst.addr,
            read_finished[i].start,
            taken,
            bound,
            delay,
            read_finished[i].beats
        );
    end
  end
  if (check_writes) begin
    foreach (write_finished[i]) begin
      longint taken;
      longint bound;
      taken = write_finished[i].finish - write_finished[i].start;
      bound = 6 + 4 * write_finished[i].beats;
      if (taken - bound > worst_write) worst_write = taken - bound;
      if (taken > bound) begin
        late_writes++;
        if (late_writes <= 4)
          $display(
              "%s: write ID %0h addr %h, last W cycle %0d, B %0d cycles later, bound %0d (n %0d)",
              what,
              write_finished[i].burst.id,
              write_finished[i].burst.addr,
              write_finished[i].start,
              taken,
              bound,
              write_finished[i].beats
          );
      end
    end
  end
  if (worst_index >= 0)
    $display(
        "%s: closest read to the bound: ID %0h addr %h, AR cycle %0d, last R beat %0d cycles later, n %0d",
        what,
        read_finished[worst_index].burst.id,
        read_finished[worst_index].burst.addr,
        read_finished[worst_index].start,
        read_finished[worst_index].finish - read_finished[worst_index].start,
        read_finished[worst_index].beats
    );
  $display(
      "%s: %0d read bursts and %0d writes timed, D %0d cycles, longest read %0d cycles, worst margin %0d and %0d cycles, %0d and %0d late",
      what, read_finished.size(), write_finished.size(), delay, longest_read, -worst_read,
      -worst_write, late_reads, late_writes);
  expect_true(read_finished.size() > 0, $sformatf("%s: no read response was timed", what));
  expect_true(!check_writes || write_finished.size() > 0, $sformatf(
              "%s: no write response was timed", what));
  expect_true(
      read_active.size() == 0 && (!check_writes || write_active.size() == 0), $sformatf(
      "%s: %0d reads and %0d writes never completed", what, read_active.size(), write_active.size()
      ));
  expect_true(late_reads == 0, $sformatf(
              "%s: %0d read bursts past the response-time bound", what, late_reads));
  expect_true(late_writes == 0, $sformatf(
              "%s: %0d write bursts past the response-time bound", what, late_writes));
endtask

// U of the refresh section, in slots
function int refresh_close_bound(bit per_bank);
  int close_time;
  close_time = timing.tccd + ((timing.trtp > timing.wl + 2 + timing.twr) ? timing.trtp :
      timing.wl + 2 + timing.twr);
  if (timing.tras > close_time) close_time = timing.tras;
  return close_time + timing.trp + (per_bank ? timing.trrefd : timing.trfc) + timing.tccd + 17;
endfunction

// The age cap bound of one request that waits: from the later of its aged cycle and the last
// column command of every older request of its PC, plus U for each refresh of the PC on the way,
// and U - tRREFD + tRFCSB for a REFSB to the request's own bank. A refresh counts from half the
// time it keeps the request's ACT out before that cycle.
task aged_first_command(tb_line_request request, longint entry, string what, bit per_bank = 1'b0,
                        int limit = 4000);
  longint settled;
  longint aged;
  longint start;
  longint first_cycle;
  longint bound;
  int pc;
  int waited;
  int refreshes;
  int own_bank;
  pc = request.location.pc;
  aged = entry + age_cap;
  settled = -1;
  waited = 0;
  while (request.first_slot < 0 && waited < limit) begin
    bit older;
    @(negedge vif.clk);
    waited++;
    older = 1'b0;
    foreach (order.reads[pc][i])
    if (order.reads[pc][i].sequence_number < request.sequence_number) older = 1'b1;
    foreach (order.writes[pc][i])
    if (order.writes[pc][i].sequence_number < request.sequence_number) older = 1'b1;
    if (older) settled = longint'(cycle);
  end
  expect_true(request.first_slot >= 0, $sformatf(
              "%s: no column command within %0d cycles", what, limit));
  if (request.first_slot < 0) return;
  start = (settled > aged) ? settled : aged;
  refreshes = 0;
  own_bank = 0;
  foreach (refresh_slots[pc][i]) begin
    int held;
    held = (refresh_banks[pc][i] < 0) ? timing.trfc :
        ((refresh_banks[pc][i] == request.location.bank) ? timing.trfcsb : timing.trrefd);
    if (refresh_slots[pc][i] < 2 * (start - (held + 1) / 2) ||
        refresh_slots[pc][i] > request.first_slot)
      continue;
    if (refresh_banks[pc][i] == request.location.bank) own_bank++;
    else refreshes++;
  end
  first_cycle = request.first_slot / 2;
  bound = start + age_cap_bound(request.is_write) +
      (refreshes * refresh_close_bound(per_bank) +
       own_bank * (refresh_close_bound(per_bank) - timing.trrefd + timing.trfcsb) + 1) / 2;
  $display(
      "%s: entered cycle %0d, aged %0d, older requests done %0d, first column command in cycle %0d, %0d refreshes and %0d to its bank on the way, bound cycle %0d",
      what, entry, aged, settled, first_cycle, refreshes, own_bank, bound);
  expect_true(first_cycle <= bound, $sformatf(
              "%s: first column command in cycle %0d, %0d cycles past the age cap bound",
              what,
              first_cycle,
              first_cycle - bound
              ));
endtask

int room_holds;

// The ports show the entry cycle E only within limits, so every request gets an interval
// [entry_low, entry_high] that holds E. A read line is bounded by the reorder buffer, counted by
// read beats and R handshakes since reset. A write has no upper limit in the specification, so
// it is taken to enter 1 cycle after its W handshake while the write queue has room.
function void bound_entries();
  int first_beat[tb_burst];
  tb_line_request read_by_beat[int];
  tb_line_request held[NUM_PC][$];
  tb_line_request writes[$];
  int beats;
  longint low_path[NUM_PC];
  longint high_path;

  // beat numbers of the read lines
  room_holds = 0;
  beats = 0;
  foreach (ar_log[i]) begin
    first_beat[ar_log[i]] = beats;
    beats += int'(ar_log[i].len) + 1;
  end
  for (int pc = 0; pc < NUM_PC; pc++) begin
    low_path[pc] = -1;
    foreach (order.requests[pc][i]) begin
      tb_line_request request;
      request = order.requests[pc][i];
      if (request.is_write) writes.push_back(request);
      else if (!first_beat.exists(request.burst))
        fail_check($sformatf("read line %h: AR handshake not logged since reset", request.line));
      else read_by_beat[first_beat[request.burst]+request.beat] = request;
    end
  end

  // read beats in AR and beat order, refused and forwarded ones included
  high_path = -1;
  foreach (ar_log[i]) begin
    for (int beat = 0; beat <= ar_log[i].len; beat++) begin
      int k;
      longint low;
      longint high;
      tb_line_request request;
      k = first_beat[ar_log[i]] + beat;
      low = longint'(ar_log[i].t_request) + 2;
      high = low;
      if (k >= 67) begin
        if (k - 67 < r_handshakes.size()) begin
          if (r_handshakes[k-67] + 2 > low) low = r_handshakes[k-67] + 2;
        end else if (read_by_beat.exists(k))
          fail_check($sformatf(
                     "read line %h: beat %0d entered before R handshake %0d",
                     read_by_beat[k].line,
                     k,
                     k - 67
                     ));
      end
      if (high_path + 1 > high) high = high_path + 1;
      if (k >= 64 && k - 64 < r_handshakes.size() && r_handshakes[k-64] + 1 > high)
        high = r_handshakes[k-64] + 1;
      if (!read_by_beat.exists(k)) begin
        high_path = high;
        continue;
      end
      request = read_by_beat[k];

      // reads of a PC enter in AR order
      if (low_path[request.location.pc] > low) low = low_path[request.location.pc];
      low_path[request.location.pc] = low;

      // the upper limit only holds while the read queue has room
      high = hold_for_room(held[request.location.pc], high);
      high_path = high;
      request.entry_low = low;
      request.entry_high = high;
      if (!request.forwarded && request.last_slot >= 0)
        held[request.location.pc].push_back(request);
    end
  end

  // writes, one W handshake a cycle in order
  writes.sort with (item.sequence_number);
  for (int pc = 0; pc < NUM_PC; pc++) held[pc].delete();
  high_path = -1;
  foreach (writes[i]) begin
    longint low;
    if (writes[i].beat >= writes[i].burst.w_cycles.size()) begin
      fail_check(
          $sformatf(
          "write line %h: no W handshake recorded for beat %0d", writes[i].line, writes[i].beat));
      continue;
    end
    low = writes[i].burst.w_cycles[writes[i].beat] + 1;
    writes[i].entry_low = low;
    writes[i].entry_high =
        hold_for_room(held[writes[i].location.pc], (high_path + 1 > low) ? high_path + 1 : low);
    high_path = writes[i].entry_high;
    if (writes[i].last_slot >= 0) held[writes[i].location.pc].push_back(writes[i]);
  end
endfunction

// First cycle from start in which the queue surely has room. An earlier request may hold an entry
// from its entry_low on. The release of an entry is not given at the ports, so an entry counts
// as held until 2 cycles after its last column command, which can only delay the limit.
function longint hold_for_room(ref tb_line_request held[$], input longint start);
  longint now;
  now = start;
  forever begin
    int taken;
    taken = 0;
    for (int i = held.size() - 1; i >= 0; i--) begin
      if (held[i].last_slot / 2 + 2 < now) held.delete(i);
      else if (held[i].entry_low <= now) taken++;
    end
    if (taken < queue_depth) begin
      if (now > start) room_holds++;
      return now;
    end
    now++;
  end
endfunction

// first column command of a request, the RMW read of a partial write in ECC mode
function longint first_command_slot(tb_line_request request);
  if (request.rmw_slot >= 0 && (request.first_slot < 0 || request.rmw_slot < request.first_slot))
    return request.rmw_slot;
  return request.first_slot;
endfunction

// The age cap bound L on every request that the monitor followed, with E known only within its
// limits. Every request that may have entered first counts as older, so its last column command
// can start the count, and the count starts no earlier than entry_high + AGE_CAP. Both choices
// can only lengthen the bound. Refreshes count from the earliest start that the limits allow,
// because each one adds U. Forwarded reads are not requests and are left out.
task check_age_caps(string what, bit per_bank);
  int checked;
  int aged_waits;
  int late;
  longint worst;
  longint widest;
  checked = 0;
  aged_waits = 0;
  late = 0;
  worst = -1000000;
  widest = 0;
  bound_entries();
  for (int pc = 0; pc < NUM_PC; pc++) begin
    tb_line_request by_entry[$];
    foreach (order.requests[pc][i])
    if (!order.requests[pc][i].forwarded) by_entry.push_back(order.requests[pc][i]);
    by_entry.sort with (item.entry_low);

    foreach (by_entry[i]) begin
      tb_line_request request;
      longint settled;
      longint surely_settled;
      longint aged;
      longint start;
      longint earliest_start;
      longint first_cycle;
      longint bound;
      int refreshes;
      int own_bank;
      request = by_entry[i];
      if (first_command_slot(request) < 0 || request.entry_low < 0) begin
        fail_check($sformatf(
                   "%s: %s of line %h (request %0d) never issued or has no entry limits",
                   what,
                   request.is_write ? "write" : "read",
                   request.line,
                   request.sequence_number
                   ));
        continue;
      end
      if (request.entry_high - request.entry_low > widest)
        widest = request.entry_high - request.entry_low;

      // older requests, possibly and surely
      settled = -1;
      surely_settled = -1;
      foreach (by_entry[k]) begin
        tb_line_request other;
        other = by_entry[k];
        if (other.entry_low > request.entry_high) break;
        if (k == i) continue;
        if (other.entry_low < request.entry_high || (!other.is_write && request.is_write)) begin
          if (other.last_slot / 2 > settled) settled = other.last_slot / 2;
        end
        if (other.entry_high < request.entry_low ||
            (other.entry_high == request.entry_low && !other.is_write && request.is_write)) begin
          if (other.last_slot / 2 > surely_settled) surely_settled = other.last_slot / 2;
        end
      end

      aged = request.entry_high + age_cap;
      start = (settled > aged) ? settled : aged;
      earliest_start = request.entry_low + age_cap;
      if (surely_settled > earliest_start) earliest_start = surely_settled;
      first_cycle = first_command_slot(request) / 2;
      checked++;
      if (first_cycle > aged) aged_waits++;
      refreshes = 0;
      own_bank  = 0;
      foreach (refresh_slots[pc][k]) begin
        int held;
        held = (refresh_banks[pc][k] < 0) ? timing.trfc :
            ((refresh_banks[pc][k] == request.location.bank) ? timing.trfcsb : timing.trrefd);
        if (refresh_slots[pc][k] < 2 * (earliest_start - (held + 1) / 2) ||
            refresh_slots[pc][k] > first_command_slot(
                request
            ))
          continue;
        if (refresh_banks[pc][k] == request.location.bank) own_bank++;
        else refreshes++;
      end
      bound = start + age_cap_bound(request.is_write) +
          (refreshes * refresh_close_bound(per_bank) +
           own_bank * (refresh_close_bound(per_bank) - timing.trrefd + timing.trfcsb) + 1) / 2;
      if (first_cycle - bound > worst) worst = first_cycle - bound;
      if (first_cycle > bound) begin
        late++;
        if (late <= 4)
          $display(
              "%s: %s of line %h PC%0d bank %0d, entry %0d to %0d, aged %0d, older requests done %0d, first column command %0d, %0d refreshes and %0d to its bank, bound %0d",
              what,
              request.is_write ? "write" : "read",
              request.line,
              pc,
              request.location.bank,
              request.entry_low,
              request.entry_high,
              aged,
              settled,
              first_cycle,
              refreshes,
              own_bank,
              bound
          );
      end
    end
  end
  $display(
      "%s: age cap bound checked on %0d requests, %0d issued after they were aged, widest entry interval %0d cycles, %0d held for a full queue, worst margin %0d cycles, %0d late",
      what, checked, aged_waits, widest, room_holds, -worst, late);
  expect_true(checked > 0 && aged_waits > 0, $sformatf(
              "%s: no request waited past its age cap, so the bound was not exercised", what));
  expect_true(late == 0, $sformatf("%s: %0d requests past the age cap bound", what, late));
endtask

// the line request of a burst that has just been accepted
function tb_line_request request_of(tb_burst burst);
  int pc;
  tb_location_t location;
  location = decode_line(longint'(burst.addr) >> LINE_OFFSET_WIDTH);
  pc = location.pc;
  if (burst.is_write) begin
    foreach (order.writes[pc][i])
    if (order.writes[pc][i].burst == burst) return order.writes[pc][i];
  end else begin
    foreach (order.reads[pc][i]) if (order.reads[pc][i].burst == burst) return order.reads[pc][i];
  end
  return null;
endfunction

// DR-19: twelve writes to row X of bank 3 take every staging line of PC0 while row Y is open,
// then a write U to row Y arrives without a staging line. A write to row Y has just opened it, so
// tRAS and write recovery hold the PRE to row Y back until U has arrived.
task test_dr19_staged_writes_other_row();
  tb_burst late_write;
  longint unsigned row_y;
  longint unsigned row_x;
  longint sent;
  longint late_handshake;
  longint close_y;
  string what;
  what = "staged writes to row X, U to row Y";
  default_settings();
  refresh_enable = 1'b0;
  apply_reset(10);
  initialize();
  order.start(age_cap, 1'b0);
  row_y = line_address(1'b0, 3, 40, 0);
  row_x = line_address(1'b0, 3, 80, 0);
  write_line(row_y + 128 * 14, 3);
  start_phy_watch();
  row_events.delete();
  record_rows = 1'b1;
  sent = longint'(cycle);
  for (int i = 0; i < 12; i++) write_line(row_x + 128 * i, 4);
  late_write = make_burst(1'b1, 5, row_y + 128 * 12, 0, 6, BURST_INCR);
  send_write(late_write);
  while (w_queue.size() != 0) @(negedge vif.clk);
  late_handshake = longint'(cycle) - 1;
  wait_issued(late_write, 3000);
  record_rows = 1'b0;

  // the case needs U waiting before the PRE that closes row Y
  close_y = first_row_event(ROW_PRE, sent, 0);
  $display("%s: W handshake of U in cycle %0d, row Y closed in cycle %0d", what, late_handshake,
           close_y);
  expect_true(close_y > late_handshake + 1, {what, ": row Y closed before U arrived"});
  wait_idle(3000, what);
  send_read(make_burst(1'b0, 6, row_x, 15, 6, BURST_INCR));
  read_line(row_y + 128 * 12, 7);
  wait_idle(3000, {what, ", read back"});
  check_device_image();
endtask

// DR-20: an aged read owns a bank open to another row while younger hits keep arriving
task test_dr20_owner_under_hits();
  tb_burst owner_burst;
  tb_line_request owner;
  bit stream_done;
  int bank;
  default_settings();
  refresh_enable = 1'b0;
  age_cap = 64;
  apply_reset(10);
  initialize();
  order.start(age_cap, 1'b0);
  bank = 6;
  order.watch_pc = 0;
  order.watch_bank = bank;
  order.bank_log.delete();
  start_response_watch();
  stream_done = 1'b0;
  fork
    begin
      int n;
      n = 0;
      while (!stream_done) begin
        send_read(make_burst(
                  1'b0,
                  8 + n % 8,
                  line_address(
                      1'b0, bank, 100, $urandom_range(0, 15)
                  ) + 32 * $urandom_range(
                      0, 1
                  ),
                  0,
                  5,
                  BURST_INCR
                  ));
        n++;
        while (ar_queue.size() > 1) @(posedge vif.clk);
      end
    end
    begin
      repeat (200) @(posedge vif.clk);
      owner_burst = make_burst(1'b0, 1, line_address(1'b0, bank, 300, 5), 0, 6, BURST_INCR);
      send_read(owner_burst);
      wait_accepted(owner_burst);
      owner = request_of(owner_burst);
      expect_true(owner != null, "no line request for the aged read");
      if (owner != null) begin
        aged_first_command(owner, longint'(owner_burst.t_request) + 2, "aged read under hits");
        expect_true(owner.first_slot / 2 >= longint'(owner_burst.t_request) + 2 + age_cap,
                    "the read under hits issued before it was aged, so the case was not built");
      end
      repeat (300) @(posedge vif.clk);
      stream_done = 1'b1;
    end
  join
  wait_idle(6000, "hit stream and aged read");
  if (owner != null && owner.first_slot >= 0)
    check_owner(owner, longint'(owner_burst.t_request) + 2 + age_cap + 8, "aged read under hits");
  check_response_times("aged read under hits", 1'b0);
endtask

// DR-21: a lone aged write forces write mode while an aged read waits, and no other write or
// RMW read exists to complete a batch
task test_dr21_lone_aged_write();
  tb_burst write_burst;
  tb_burst read_burst;
  tb_line_request aged_read;
  bit stream_done;
  default_settings();
  refresh_enable = 1'b0;
  age_cap = 32;
  apply_reset(10);
  initialize();
  order.start(age_cap, 1'b0);

  // bank 9 open to another row, so the write needs a PRE and an ACT
  read_line(line_address(1'b0, 9, 21, 0), 1);
  wait_idle(4000, "opening read");
  stream_done = 1'b0;
  fork
    begin
      int n;
      n = 0;
      while (!stream_done) begin
        send_read(make_burst(1'b0, 0, line_address(1'b0, 5, 100, n % 16), 0, 6, BURST_INCR));
        n++;
        while (ar_queue.size() > 1 || model.outstanding_reads > 8) @(posedge vif.clk);
      end
    end
    begin
      repeat (100) @(posedge vif.clk);
      write_burst = make_burst(1'b1, 2, line_address(1'b0, 9, 20, 4), 0, 5, BURST_INCR);
      send_write(write_burst);
      wait_accepted(write_burst);
      repeat (4) @(posedge vif.clk);
      read_burst = make_burst(1'b0, 3, line_address(1'b0, 5, 200, 6), 0, 6, BURST_INCR);
      send_read(read_burst);
      wait_accepted(read_burst);
      aged_read = request_of(read_burst);
      expect_true(aged_read != null, "no line request for the aged read");
      if (aged_read != null)
        aged_first_command(aged_read, longint'(read_burst.t_request) + 2,
                           "aged read behind a lone aged write");
      wait_issued(write_burst, 2000);

      // both were aged and waiting at once
      expect_true(write_burst.last_column_slot / 2 >= longint'(write_burst.t_request) + 1 + age_cap,
                  "the lone write issued before it was aged, so the case was not built");
      expect_true(
          aged_read != null && write_burst.last_column_slot / 2 >=
                  longint'(read_burst.t_request) + 2 + age_cap,
          "the lone write issued before the read was aged, so the case was not built");
      repeat (100) @(posedge vif.clk);
      stream_done = 1'b1;
    end
  join
  wait_idle(4000, "lone aged write and aged read");
  read_line(line_address(1'b0, 9, 20, 4), 4);
  wait_idle(4000, "read back");
  check_device_image();
endtask

// DR-22: single-beat reads of rotating IDs, one AR a cycle, all row hits on both PCs, so lines
// arrive and bypass into the R register in every cycle. Every 256 reads RREADY is low for one
// cycle, which the bound allows, and the line that arrives then has to wait in the ROB while
// younger lines keep arriving.
task test_dr22_rob_behind_bypass();
  default_settings();
  refresh_enable = 1'b0;
  apply_reset(10);
  initialize();
  order.start(age_cap, 1'b0);
  for (int pc = 0; pc < NUM_PC; pc++)
    for (int bank = 0; bank < 4; bank++) read_line(line_address(1'(pc), bank, 10, 0), 1);
  wait_idle(4000, "row opening reads");
  start_response_watch();
  for (int i = 0; i < 4000; i++) begin
    read_line(line_address(1'(i % 2), (i / 2) % 4, 10, (i / 8) % 16), 16 + i % 200);
    if (i % 256 == 100) begin
      @(negedge vif.clk);
      ready_percent = 0;
      @(negedge vif.clk);
      ready_percent = 100;
    end
    while (ar_queue.size() > 2) @(posedge vif.clk);
  end
  wait_idle(20000, "single-beat read stream");
  check_response_times("single-beat read stream", 1'b0);

  // RREADY low in every other cycle, row hits of PC1 and every 32 reads an older read of PC0
  // to another row, whose line returns after younger ones
  start_response_watch();
  fork
    begin
      for (int i = 0; i < 2000; i++) begin
        if (i % 32 == 0) read_line(line_address(1'b0, 7, 20 + (i / 32) % 2, i % 16), 15);
        read_line(line_address(1'b1, i % 4, 10, (i / 4) % 16), 16 + i % 200);
        while (ar_queue.size() > 2) @(posedge vif.clk);
      end
      wait_idle(20000, "reads under RREADY low every other cycle");
      ready_percent = 100;
    end
    while (!axi_idle() || ready_percent != 100) begin
      @(negedge vif.clk);
      ready_percent = (ready_percent == 0) ? 100 : 0;
    end
  join
  ready_percent = 100;
  check_response_times("reads under RREADY low every other cycle", 1'b0);
endtask

// DR-23: in per-bank mode every refresh is urgent at once, and the bank that a hit stream keeps
// open is the last of each round, so its REFSB meets an aged read to another row of it
task refsb_own_bank(int refresh_cycles, int aged_offset);
  int bank;
  int waited;
  int owed;
  bit stream_done;
  tb_burst aged_burst;
  tb_line_request aged;
  string what;
  bank = 5;
  what = $sformatf("aged read, tRFCSB %0d, aged %0d cycles from the rise", refresh_cycles,
                   aged_offset);

  stream_done = 1'b0;
  fork
    begin
      int n;
      n = 0;
      while (!stream_done) begin
        send_read(make_burst(
                  1'b0,
                  (n % 4 == 3) ? 3 : 0,
                  line_address(
                      1'b0, bank, 100, $urandom_range(0, 15)
                  ) + 32 * $urandom_range(
                      0, 1
                  ),
                  0,
                  5,
                  BURST_INCR
                  ));
        n++;
        while (ar_queue.size() > 1) @(posedge vif.clk);
      end
    end
    begin
      // wait for the round to come down to the stream's bank
      waited = 0;
      owed   = 0;
      while (waited < 8000) begin
        owed = 0;
        for (int b = 0; b < num_banks; b++) if (!rules.refreshed_in_round[0][b]) owed++;
        if (owed == 1 && !rules.refreshed_in_round[0][bank]) break;
        @(posedge vif.clk);
        waited++;
      end
      expect_true(owed == 1 && !rules.refreshed_in_round[0][bank], $sformatf(
                  "%s: the round never came down to bank %0d alone", what, bank));
      wait_phase(0, aged_offset - age_cap - 2, 2);
      aged_burst = make_burst(1'b0, 1, line_address(1'b0, bank, 300 + aged_offset + 20, 7), 0, 6,
                              BURST_INCR);
      send_read(aged_burst);
      wait_accepted(aged_burst);
      aged = request_of(aged_burst);
      expect_true(aged != null, {what, ": no line request"});
      if (aged != null) begin
        aged_first_command(aged, longint'(aged_burst.t_request) + 2, what, 1'b1);
        if (rules.last_refsb[0][bank] >= 2 * (longint'(aged_burst.t_request) + 2 + age_cap) &&
            rules.last_refsb[0][bank] <= aged.first_slot)
          own_bank_refreshes++;
      end
      repeat (50) @(posedge vif.clk);
      stream_done = 1'b1;
    end
  join
  wait_idle(6000, what);
endtask

int own_bank_refreshes;

task test_dr23_refsb_own_bank();
  int offsets[$];
  offsets = '{-12, -4, 0, 4};
  own_bank_refreshes = 0;
  foreach (offsets[k]) begin
    for (int setting = 0; setting < 2; setting++) begin
      default_settings();
      refresh_per_bank = 1'b1;
      refresh_postpone = 1;
      refresh_pull_in = 0;
      age_cap = 64;
      if (setting == 1) timing.trfcsb = 600;
      apply_reset(10);
      initialize();
      order.start(age_cap, 1'b0);
      start_response_watch();
      refsb_own_bank(timing.trfcsb, offsets[k]);
    end
  end
  $display("REFSB to the aged read's own bank while it waited: %0d of %0d runs",
           own_bank_refreshes, 2 * offsets.size());
  expect_true(own_bank_refreshes > 0, "no REFSB to the aged read's own bank while it waited");
endtask

// DR-24: pull-ins around an AR handshake of a read that hits an open row. The read counts when
// the row is open and no refresh is due at its handshake, as the idle latency target requires.
int pull_in_measured;
int pull_in_met;
int pull_in_worst;

task hit_read_at_rise(longint unsigned address, int bank, int row, int offset, string mode);
  longint unsigned accepted;
  longint rise;
  longint from_rise;
  int latency;
  int waited;
  int debt;
  int budget;
  bit hit;
  budget = (timing.rl + 1) / 2 + 10;
  rise   = longint'(cycle) + cycles_to_rise(0);
  wait_phase(0, offset, 2);
  accepted = ar_count;
  read_line(address, 2);
  while (ar_count == accepted) @(negedge vif.clk);
  debt = rules.debt[0];
  hit = rules.open[0][bank] && rules.open_row[0][bank] == row && debt <= 0;
  from_rise = longint'(last_ar_cycle) - rise;
  waited = 0;
  while (vif.r_valid !== 1'b1 && waited < 2000) begin
    @(posedge vif.clk);
    waited++;
  end
  latency = int'(cycle - last_ar_cycle);
  $display(
      "pull-in at a hit (%s): AR handshake %0d cycles from the debt rise, debt %0d, row %s, first RVALID after %0d cycles, budget %0d",
      mode, from_rise, debt, rules.open[0][bank] ? "open" : "closed", latency, budget);
  if (hit) begin
    pull_in_measured++;
    if (latency > pull_in_worst) pull_in_worst = latency;
    if (from_rise >= -2 && from_rise <= 2) pull_in_met++;
    expect_true(latency <= budget, $sformatf(
                "%s: read hitting an open row, AR %0d cycles from the debt rise: first RVALID after %0d cycles, target %0d",
                mode,
                from_rise,
                latency,
                budget
                ));
  end
  wait_idle(4000, "read at the pull-in");
endtask

task set_page_policy(thb_page_e policy);
  page_policy = policy;
  reg_write(REG_SCHED0, {16'(age_cap), 14'd0, 2'(page_policy)});
endtask

task test_dr24_pull_in_at_hit();
  longint unsigned address;
  pull_in_measured = 0;
  pull_in_met = 0;
  pull_in_worst = 0;
  address = line_address(1'b0, 2, 77, 0);

  // all-bank: the bank is closed under closed paging once an interval, so that pull-ins bring
  // the debt down again, and reopened shortly before the rise
  default_settings();
  apply_reset(10);
  initialize();
  repeat (2000) @(posedge vif.clk);
  for (int offset = -6; offset <= 6; offset++) begin
    set_page_policy(PAGE_CLOSED);
    read_line(address + 64 * 30, 1);
    wait_idle(4000, "bank closing read");
    wait_phase(0, -150, 0);
    set_page_policy(PAGE_OPEN);
    read_line(address, 1);
    wait_idle(4000, "row opening read");
    hit_read_at_rise(address + 128 * (1 + (offset + 6) % 14), 2, 77, offset, "all-bank");
  end

  // per-bank: the open bank is the last one owed in its round, so the pull-in at the next rise
  // can only go to it
  default_settings();
  refresh_per_bank = 1'b1;
  apply_reset(10);
  initialize();
  repeat (2000) @(posedge vif.clk);
  for (int offset = -3; offset <= 4; offset++) begin
    int waited;
    int owed;
    read_line(address, 1);
    wait_idle(4000, "row opening read");
    waited = 0;
    owed   = 0;
    while (waited < 8000) begin
      owed = 0;
      for (int b = 0; b < num_banks; b++) if (!rules.refreshed_in_round[0][b]) owed++;
      if (owed == 1 && !rules.refreshed_in_round[0][2]) break;
      @(posedge vif.clk);
      waited++;
    end
    expect_true(owed == 1 && !rules.refreshed_in_round[0][2],
                "per-bank: the round never came down to the open bank alone");
    hit_read_at_rise(address + 128 * (1 + (offset + 3) % 14), 2, 77, offset, "per-bank");
  end
  $display(
      "pull-in at a hit: %0d reads hit an open row with no refresh due, %0d within 2 cycles of the rise, worst %0d",
      pull_in_measured, pull_in_met, pull_in_worst);
  expect_true(pull_in_met >= 6, $sformatf(
              "only %0d reads hit an open row with no refresh due within 2 cycles of a debt rise",
              pull_in_met
              ));
endtask

// DR-25: ACT-bound traffic of both PCs under open paging, so scheduler PREs compete with the
// ACTs for the row slots
task test_dr25_pre_in_act_slot();
  longint unsigned pre_count;
  bit running;
  default_settings();
  refresh_enable = 1'b0;
  page_policy = PAGE_OPEN;
  timing.trrd = 2;
  timing.tfaw = 8;
  timing.tras = 8;
  timing.trc = 20;
  timing.trp = 6;
  timing.trcd = 6;
  apply_reset(10);
  initialize();
  order.start(age_cap, 1'b0);
  order.turns_on = 1'b1;
  pre_count = 0;
  running = 1'b1;
  fork
    while (running) begin
      @(negedge vif.clk);
      for (int s = 0; s < NUM_SLOTS; s++) if (vif.phy_req.row[s].cmd == ROW_PRE) pre_count++;
    end
    begin
      fork
        for (int i = 0; i < 3000; i++) begin
          read_line(line_address(
                    1'($urandom_range(
                        0, 1
                    )),
                    $urandom_range(
                        0, num_banks - 1
                    ),
                    $urandom_range(
                        0, 63
                    ),
                    $urandom_range(
                        0, 15)
                    ), i % 4);
          while (ar_queue.size() > 4) @(posedge vif.clk);
        end
        for (int i = 0; i < 3000; i++) begin
          write_line(line_address(
                     1'($urandom_range(
                         0, 1
                     )),
                     $urandom_range(
                         0, num_banks - 1
                     ),
                     64 + $urandom_range(
                         0, 63
                     ),
                     $urandom_range(
                         0, 15)
                     ), 4 + i % 4);
          while (aw_queue.size() > 4) @(posedge vif.clk);
        end
      join
      wait_idle(40000, "ACT-bound traffic under open paging");

      // four banks a PC, so nearly every request needs a PRE before its ACT
      fork
        for (int i = 0; i < 2000; i++) begin
          read_line(line_address(
                    1'($urandom_range(
                        0, 1
                    )),
                    $urandom_range(
                        0, 3
                    ),
                    $urandom_range(
                        0, 255
                    ),
                    $urandom_range(
                        0, 15)
                    ), i % 4);
          while (ar_queue.size() > 4) @(posedge vif.clk);
        end
        for (int i = 0; i < 2000; i++) begin
          write_line(line_address(
                     1'($urandom_range(
                         0, 1
                     )),
                     $urandom_range(
                         0, 3
                     ),
                     256 + $urandom_range(
                         0, 255
                     ),
                     $urandom_range(
                         0, 15)
                     ), 4 + i % 4);
          while (aw_queue.size() > 4) @(posedge vif.clk);
        end
      join
      wait_idle(40000, "ACT-bound traffic to four banks");
      running = 1'b0;
    end
  join
  $display(
      "PRE against ACTs: both offered an allowed ACT in %0d cycles, longest run %0d, widest difference %0d, %0d PREs",
      order.turns[0].cycles_held, order.turns[0].longest_run, order.turns[0].worst, pre_count);
  expect_true(order.turns[0].cycles_held >= 1000, $sformatf(
              "both PCs offered allowed ACTs in only %0d cycles, the case needs 1000 or more",
              order.turns[0].cycles_held
              ));
  expect_true(pre_count >= 1000, $sformatf("only %0d scheduler PREs", pre_count));
  check_device_image();
endtask

// Stress aimed at the review cases, settings drawn from the seed: a small age cap, low
// watermarks, ECC on, full writes and reads to half of the lines of three rows in two banks of
// each PC, partial writes to the other half, refresh pull-ins in either refresh mode and TEMP
// changes. A third of the reads go to a line that a pending read holds, so that reads share
// lines with forwarded reads. Pending write lines stay below the queue depth, so the schedulers
// take every request at once as the response-time bound assumes. Every response is timed
// against that bound and every request against the age cap bound.
function bit line_held(longint unsigned line);
  foreach (ar_queue[k]) begin
    for (int other = 0; other <= ar_queue[k].len; other++)
    if (longint'(ar_queue[k].beat_address(other)) >> LINE_OFFSET_WIDTH == line) return 1'b1;
  end
  for (int pc = 0; pc < NUM_PC; pc++)
  foreach (order.reads[pc][i]) if (order.reads[pc][i].line == line) return 1'b1;
  return 1'b0;
endfunction

function longint unsigned stress_line(int banks[2], bit pc, int bank_index, int row, int col);
  return line_address(pc, banks[bank_index], 40 + 7 * row, col);
endfunction

task test_review_stress();
  int banks[2];
  int operations;
  int shared_reads;
  longint unsigned temp_changes;
  default_settings();
  ecc_mode = 1'b1;
  model.unwritten_known = 1'b0;
  age_cap = $urandom_range(16, 64);
  wr_high = $urandom_range(3, 10);
  wr_low = $urandom_range(1, wr_high - 1);
  wdb_high = $urandom_range(4, 16);
  page_policy = thb_page_e'($urandom_range(0, 2));
  refresh_per_bank = 1'($urandom_range(0, 1));
  refresh_pull_in = $urandom_range(1, 8);
  refresh_postpone = $urandom_range(1, 8);

  // U stays below the shortest interval at the rate of 2, the fastest rate used here
  timing.trefi = 2400;
  for (int code = 0; code < NUM_TEMP_CODES; code++)
    temp_rate[code] = thb_rate_e'($urandom_range(RATE_QUARTER, RATE_DOUBLE));
  banks[0] = $urandom_range(0, num_banks - 1);
  banks[1] = (banks[0] + $urandom_range(1, num_banks - 1)) % num_banks;
  $display(
      "stress: AGE_CAP %0d, WR_HIGH %0d, WR_LOW %0d, WDB_HIGH %0d, page policy %0d, %s refresh, pull-in %0d, postpone %0d, banks %0d and %0d",
      age_cap, wr_high, wr_low, wdb_high, page_policy, refresh_per_bank ? "per-bank" : "all-bank",
      refresh_pull_in, refresh_postpone, banks[0], banks[1]);
  apply_reset(10);
  initialize();

  // every line starts written, so ECC reads have known data
  for (int pc = 0; pc < NUM_PC; pc++)
    for (int b = 0; b < 2; b++)
      for (int row = 0; row < 3; row++)
        for (int col = 0; col < 16; col++) write_line(stress_line(banks, 1'(pc), b, row, col), 1);
  wait_idle(40000, "stress prefill");
  settle_writes();
  order.start(age_cap, 1'b0, 1'b0);
  start_response_watch();

  temp_changes = 0;
  shared_reads = 0;
  operations   = 2000;
  for (int i = 0; i < operations; i++) begin
    int kind;
    bit pc;
    int b;
    int row;
    int col;
    tb_burst burst;
    kind = $urandom_range(0, 99);
    pc = 1'($urandom_range(0, 1));
    b = $urandom_range(0, 1);
    row = $urandom_range(0, 2);
    if (kind < 40) begin
      tb_line_request pending[$];
      for (int p = 0; p < NUM_PC; p++)
      foreach (order.reads[p][k]) pending.push_back(order.reads[p][k]);
      if (kind < 13 && pending.size() != 0) begin
        // a line that a pending read holds
        burst = make_burst(
            1'b0,
            $urandom_range(
                0, 7
            ),
            pending[$urandom_range(
                0, pending.size()-1
            )].line << LINE_OFFSET_WIDTH,
            0,
            6,
            BURST_INCR
        );
      end else begin
        // a burst of up to four lines alternates PCs, so it ends at most two columns further
        col = $urandom_range(0, 5);
        burst = make_burst(
            1'b0,
            $urandom_range(
                0, 7
            ),
            stress_line(
                banks, pc, b, row, col
            ),
            $urandom_range(
                0, 3
            ),
            6,
            BURST_INCR
        );
      end
      for (int beat = 0; beat <= burst.len; beat++)
      if (line_held(longint'(burst.beat_address(beat)) >> LINE_OFFSET_WIDTH)) begin
        shared_reads++;
        break;
      end
      send_read(burst);
    end else if (kind < 65) begin
      col = $urandom_range(0, 7);
      send_write(make_burst(
                 1'b1, $urandom_range(0, 7), stress_line(banks, pc, b, row, col), 0, 6, BURST_INCR
                 ));
    end else if (kind < 95) begin
      col = $urandom_range(8, 15);
      if ($urandom_range(0, 1)) begin
        burst = make_burst(1'b1, $urandom_range(0, 7), stress_line(banks, pc, b, row, col), 0, 6,
                           BURST_INCR);
        burst.fill(1'b0);
      end else begin
        int offset;
        offset = $urandom_range(0, 7);
        burst = make_burst(
            1'b1,
            $urandom_range(
                0, 7
            ),
            stress_line(
                banks, pc, b, row, col
            ) + 8 * offset,
            $urandom_range(
                0, 7 - offset
            ),
            3,
            BURST_INCR
        );
        burst.fill(1'($urandom_range(0, 1)));
      end
      send_write(burst);
    end else begin
      temp_level = 3'($urandom_range(0, NUM_TEMP_CODES - 1));
      temp_changes++;
    end

    // the queues never fill, so each request is taken when it is offered
    while (ar_queue.size() > 4 || order.writes[0].size() + order.writes[1].size() + 4 * aw_queue.size()
           > queue_depth - 8 || order.reads[0].size() + 4 * ar_queue.size() > queue_depth - 8 ||
           order.reads[1].size() + 4 * ar_queue.size() > queue_depth - 8)
    @(posedge vif.clk);
    repeat ($urandom_range(0, 2)) @(posedge vif.clk);
  end
  wait_idle(60000, "stress traffic");
  settle_writes();

  // the partially written lines, read back through the decoder
  for (int pc = 0; pc < NUM_PC; pc++)
    for (int b = 0; b < 2; b++)
      for (int row = 0; row < 3; row++)
        send_read(make_burst(1'b0, 9, stress_line(banks, 1'(pc), b, row, 8), 7, 6, BURST_INCR));
  wait_idle(20000, "stress read back");
  check_response_times("stress");
  check_age_caps("stress", refresh_per_bank);
  $display(
      "stress: %0d operations, %0d reads and %0d writes, %0d reads to a line a pending read held, %0d forwarded, %0d RDs moved from a forwarded read to a younger one, %0d TEMP changes, %0d and %0d refreshes, debt reached %0d and %0d",
      operations, model.reads_done, model.writes_done, shared_reads, order.forwarded,
      order.charges_moved, temp_changes, rules.refresh_commands[0], rules.refresh_commands[1],
      rules.max_debt_seen[0], rules.max_debt_seen[1]);
  expect_true(shared_reads > 0, "stress: no read went to a line that a pending read held");
  expect_true(order.reads_unexplained == 0, $sformatf(
              "stress: %0d reads whose column commands the monitor could not account for",
              order.reads_unexplained
              ));
  expect_true(rules.refresh_commands[0] > 0 && rules.refresh_commands[1] > 0,
              "no refresh during the stress run");
  check_device_image();
endtask

// Requests whose handshake falls in each cycle of the SRE's wait, from the cycle after the last
// PREA, REF or REFSB of the entry to the cycle in which the SRE appears when nothing arrives.
// The entry starts SR_IDLE cycles after a read completes.
function int sre_wait_bound(int kind, bit sre_seen);
  int gap;
  gap = sre_seen ? timing.tcke + timing.txs :
      (refresh_enable ? (refresh_per_bank ? timing.trfcsb : timing.trfc) : timing.trp);
  case (kind)
    0: return (gap + timing.rl + timing.trcd + 1) / 2 + 10;
    1: return (gap + timing.trcd + 1) / 2 + 12;
    default: return (gap + timing.rl + timing.trcd + 1) / 2 + 20;
  endcase
endfunction

function longint last_entry_command(longint from, longint through);
  longint last;
  last = -1;
  foreach (row_events[i]) begin
    if (row_events[i].cmd inside {ROW_PREA, ROW_REF, ROW_REFSB} &&
        longint'(row_events[i].cycle) > from && longint'(row_events[i].cycle) <= through)
      last = longint'(row_events[i].cycle);
  end
  return last;
endfunction

int sre_points_in_wait[3];

// one pass over the wait with requests of one kind: 0 read, 1 full-line write, 2 partial write
task sre_wait_pass(int kind, string mode);
  longint done;
  longint sre;
  longint entry_end;
  int first_offset;
  int last_offset;
  string kind_name;
  longint unsigned wake;
  kind_name = (kind == 0) ? "read" : ((kind == 1) ? "full-line write" : "partial write");
  wake = line_address(1'b1, 3, 41, 0);

  // the entry with nothing arriving
  wake_read(wake, done);
  wait_power(PWR_SELF_REF, 4000, {mode, ": self-refresh entry"});
  sre = first_row_event(ROW_SRE, done);
  entry_end = last_entry_command(done, sre);
  first_offset = int'(entry_end - done);
  last_offset = int'(sre - done);
  $display(
      "%s: last PREA, REF or REFSB of the entry %0d cycles and SRE %0d cycles after the wake read completed",
      mode, first_offset, last_offset);
  expect_true(sre > 0 && entry_end > 0 && sre > entry_end, {mode, ": no entry seen"});

  for (int offset = -1; offset <= last_offset - first_offset + 2; offset++) begin
    longint handshake;
    longint arrival;
    longint column;
    longint sre_now;
    longint entry_now;
    longint unsigned address;
    int latency;
    int limit;
    int waited;
    bit in_wait;
    bit debt_ok;
    string what;
    tb_burst burst;
    what = $sformatf("%s, %s %0d cycles into the wait", mode, kind_name, offset);
    wait_power(PWR_SELF_REF, 4000, {what, ": self-refresh entry"});
    wake_read(wake, done);

    // Send the request so that its handshake comes offset cycles after the latest PREA, REF or
    // REFSB of the entry, two cycles after it is queued. Without refresh the entry repeats
    // exactly. With refresh its refreshes depend on the debt, so the entry is followed live.
    waited = refresh_enable ? 0 : 3000;
    if (!refresh_enable) repeat (first_offset + offset - 3) @(posedge vif.clk);
    while (waited < 3000) begin
      longint latest;
      @(negedge vif.clk);
      #1;
      waited++;
      latest = last_entry_command(done, longint'(cycle));
      if (first_row_event(ROW_SRE, done) >= 0) break;
      if (latest >= 0 && longint'(cycle) >= latest + offset - 2) break;
    end
    address = line_address(1'(offset % 2), 4 + offset % 8, 90 + offset, (offset + kind) % 16);
    if (kind == 2) begin
      burst = make_burst(1'b1, 7, address + 4, 0, 3, BURST_INCR);
      send_write(burst);
      while (w_queue.size() != 0) @(negedge vif.clk);
      handshake = longint'(cycle) - 1;
    end else lone_request(kind != 0, address, handshake, arrival);
    debt_ok = rules.debt[0] <= 0 && rules.debt[1] <= 0;

    // first RVALID for a read, first WR of the line for a write
    column  = -1;
    waited  = 0;
    while (column < 0 && waited < 1000) begin
      if (kind == 0 && vif.r_valid === 1'b1) column = longint'(cycle);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (kind != 0 && vif.phy_req.col[s].cmd inside {COL_WR, COL_WRA}) column = longint'(cycle);
      end
      if (column < 0) begin
        @(negedge vif.clk);
        waited++;
      end
      if (rules.debt[0] > 0 || rules.debt[1] > 0) debt_ok = 1'b0;
    end
    wait_idle(4000, what);
    expect_true(column >= 0, {what, ": no response or WR"});

    // An SRE carried after the request's handshake window must not happen while it waits. The
    // handshake is in the wait when it follows the entry's last PREA, REF or REFSB and the SRE
    // had not been carried before it.
    entry_now = last_entry_command(done, column);
    sre_now   = first_row_event(ROW_SRE, done);
    if (sre_now > column) sre_now = -1;
    limit = (kind == 0) ? 2 : 1;
    expect_true(sre_now < 0 || sre_now <= handshake + limit, $sformatf(
                "%s: SRE %0d cycles after the handshake, while the request waited",
                what,
                sre_now - handshake
                ));
    in_wait = entry_now > 0 && handshake > entry_now && (sre_now < 0 || sre_now >= handshake);
    latency = int'(column - handshake);
    $display(
        "%s: handshake %0d cycles after the last entry command, SRE %s, %0d cycles to %s, bound %0d%s",
        what, handshake - entry_now, (sre_now >= 0) ? "carried" : "withdrawn", latency,
        kind == 0 ? "the first RVALID" : "the WR", sre_wait_bound(kind, sre_now >= 0),
        in_wait && debt_ok ? "" : " (outside the wait, not bounded)");
    if (in_wait && debt_ok) begin
      sre_points_in_wait[kind]++;
      expect_true(latency <= sre_wait_bound(kind, sre_now >= 0), $sformatf(
                  "%s: %0d cycles, bound %0d", what, latency, sre_wait_bound(kind, sre_now >= 0)));
    end

    // leave self-refresh and the entry behind before the next point
    if (rules.power == PWR_SELF_REF) begin
      wake_read(wake, done);
    end
  end
endtask

task sre_wait_run(bit ecc, bit refresh);
  string mode;
  default_settings();
  ecc_mode = ecc;
  model.unwritten_known = !ecc;
  refresh_enable = refresh;
  sr_enable = 1'b1;
  sr_idle = 40;
  apply_reset(10);
  initialize();
  start_phy_watch();
  row_events.delete();
  record_rows = 1'b1;
  mode = $sformatf("%s, refresh %s", ecc ? "ECC" : "no ECC", refresh ? "on" : "off");
  if (ecc) begin
    for (int offset = 0; offset < 80; offset++)
    write_line(line_address(1'(offset % 2), 4 + offset % 8, 90 + offset, (offset + 2) % 16), 1);
    write_line(line_address(1'b1, 3, 41, 0), 1);
    wait_idle(20000, "prefill");
    settle_writes();
  end
  if (ecc) sre_wait_pass(2, mode);
  else begin
    sre_wait_pass(0, mode);
    sre_wait_pass(1, mode);
  end
  record_rows = 1'b0;
  check_device_image();
endtask

task test_sre_wait_requests();
  sre_points_in_wait = '{0, 0, 0};
  sre_wait_run(1'b0, 1'b0);
  sre_wait_run(1'b1, 1'b0);
  sre_wait_run(1'b0, 1'b1);
  $display("requests in the SRE's wait: %0d reads, %0d full-line writes, %0d partial writes",
           sre_points_in_wait[0], sre_points_in_wait[1], sre_points_in_wait[2]);
  expect_true(
      sre_points_in_wait[0] >= 4 && sre_points_in_wait[1] >= 4 && sre_points_in_wait[2] >= 2,
      "too few requests fell in the SRE's wait");
endtask

// DR-26: twelve younger writes hold every staging register of PC0 while an aged write R waits
// behind a read of its line. The read waits for the age cap under a hit stream to another row of
// the bank, the writes are staged in read mode and need rows of the same bank, and R becomes
// free to issue only once they hold every register. R's first column command is checked against
// the write bound L.
task staging_holders_round(bit ecc);
  tb_burst read_burst;
  tb_burst aged_burst;
  tb_burst holders[$];
  tb_line_request aged;
  tb_line_request blocker;
  longint unsigned line;
  longint aged_handshake;
  longint last_holder;
  bit stream_done;
  string what;
  what = ecc ? "aged partial write behind twelve partial holders" :
      "aged full write behind twelve full holders";
  default_settings();
  refresh_enable = 1'b0;
  ecc_mode = ecc;
  model.unwritten_known = !ecc;
  age_cap = 32;
  wr_high = 32;
  wdb_high = 32;
  apply_reset(10);
  initialize();
  line = line_address(1'b0, 5, 30, 2);
  if (ecc) begin
    write_line(line, 1);
    for (int i = 0; i < 12; i++) write_line(line_address(1'b0, 5, 31 + i, 3), 1);
    wait_idle(10000, "prefill");
    settle_writes();
  end
  order.start(age_cap, 1'b0, 1'b0);
  stream_done = 1'b0;
  fork
    begin
      int n;
      n = 0;
      while (!stream_done) begin
        send_read(make_burst(
                  1'b0,
                  (n % 4 == 3) ? 3 : 0,
                  line_address(
                      1'b0, 5, 50, $urandom_range(0, 15)
                  ) + 32 * $urandom_range(
                      0, 1
                  ),
                  0,
                  5,
                  BURST_INCR
                  ));
        n++;
        while (ar_queue.size() > 1) @(posedge vif.clk);
      end
    end
    begin
      repeat (100) @(posedge vif.clk);
      read_burst = make_burst(1'b0, 1, line, 0, 6, BURST_INCR);
      send_read(read_burst);
      wait_accepted(read_burst);
      blocker = request_of(read_burst);
      if (ecc) aged_burst = make_burst(1'b1, 2, line + 8, 0, 3, BURST_INCR);
      else aged_burst = make_burst(1'b1, 2, line, 0, 6, BURST_INCR);
      send_write(aged_burst);
      while (w_queue.size() != 0) @(negedge vif.clk);
      aged_handshake = longint'(cycle) - 1;
      aged = request_of(aged_burst);
      for (int i = 0; i < 12; i++) begin
        if (ecc)
          holders.push_back(make_burst(
                            1'b1, 4, line_address(1'b0, 5, 31 + i, 3) + 16, 0, 3, BURST_INCR));
        else
          holders.push_back(make_burst(1'b1, 4, line_address(1'b0, 5, 31 + i, 3), 0, 6, BURST_INCR
                            ));
        send_write(holders[i]);
      end
      while (w_queue.size() != 0) @(negedge vif.clk);
      last_holder = longint'(cycle) - 1;
      expect_true(aged != null && blocker != null, {what, ": no line request"});
      if (aged != null) aged_first_command(aged, aged_handshake + 1, what);
      repeat (100) @(posedge vif.clk);
      stream_done = 1'b1;
    end
  join
  wait_idle(10000, what);

  // the holders were all in before the read ahead of R issued
  $display("%s: last holder W handshake in cycle %0d, read of R's line in cycle %0d", what,
           last_holder, blocker == null ? -1 : blocker.first_slot / 2);
  expect_true(blocker != null && blocker.first_slot / 2 > last_holder + 4, {
              what, ": the read ahead of R issued before the holders were staged"});
  read_line(line, 5);
  for (int i = 0; i < 12; i++) read_line(line_address(1'b0, 5, 31 + i, 3), 6);
  wait_idle(10000, {what, ", read back"});
  check_device_image();
endtask

task test_dr26_staging_holders();
  staging_holders_round(1'b0);
  staging_holders_round(1'b1);
endtask
