module thb_timing_invariants
  import thb_pkg::*;
#(
    parameter thb_cfg_t    CFG         = THB_CFG_DEFAULT,
    parameter int unsigned CW          = LONG_TIMING_WIDTH + 1,
    parameter int unsigned AGE_WIDTH   = 12,
    parameter int          AGE_NEVER   = 2047,
    parameter bit          ROW_GIVEN   = 1'b0,
    parameter int unsigned DELAY_WAITS = 41
) (
    input logic clk,
    input logic rst_n,
    input thb_timing_t timing,
    input thb_row_slot_t [NUM_SLOTS-1:0] issue_row,
    input thb_col_slot_t [NUM_SLOTS-1:0] issue_col,
    // only read when ROW_GIVEN is set
    // verilator lint_off UNUSEDSIGNAL
    input logic [NUM_SLOTS-1:0][MAX_ROW_WIDTH-1:0] issue_col_row,
    // verilator lint_on UNUSEDSIGNAL
    input logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0] bank_open,
    input logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][CFG.ROW_WIDTH-1:0] bank_row,
    input thb_power_e power,
    input logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][CW-1:0] bank_rc_wait,
    input logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][CW-1:0] bank_rp_wait,
    input logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][CW-1:0] bank_rfcsb_wait,
    input logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][CW-1:0] bank_ras_wait,
    input logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][CW-1:0] bank_column_pre_wait,
    input logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][CW-1:0] bank_rcd_wait,
    input logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][CW-1:0] bank_act_spacing_wait,
    input logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][CW-1:0] bank_refsb_spacing_wait,
    input logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][NUM_SLOTS:0] bank_rc_ok,
    input logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][NUM_SLOTS:0] bank_rp_ok,
    input logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][NUM_SLOTS:0] bank_rfcsb_ok,
    input logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][NUM_SLOTS-1:0] bank_pre_ok,
    input logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][NUM_SLOTS-1:0] bank_rcd_ok,
    input logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][NUM_SLOTS-1:0] bank_act_spacing_ok,
    input logic [NUM_PC-1:0][CFG.NUM_BANKS-1:0][NUM_SLOTS-1:0] bank_refsb_spacing_ok,
    input logic [NUM_PC-1:0][3:0][CW-1:0] faw_window,
    input logic [NUM_PC-1:0][1:0] faw_oldest,
    input logic [NUM_PC-1:0][CW-1:0] pc_faw_wait,
    input logic [NUM_PC-1:0][CW-1:0] pc_read_wait,
    input logic [NUM_PC-1:0][CW-1:0] pc_write_wait,
    input logic [NUM_PC-1:0][CW-1:0] pc_ref_wait,
    input logic [NUM_PC-1:0][NUM_SLOTS-1:0] pc_faw_ok,
    input logic [NUM_PC-1:0][NUM_SLOTS-1:0] pc_read_ok,
    input logic [NUM_PC-1:0][NUM_SLOTS-1:0] pc_write_ok,
    input logic [NUM_PC-1:0][NUM_SLOTS:0] pc_ref_ok,
    input logic [CW-1:0] power_wait,
    input logic [CW-1:0] mode_wait,
    input logic [CW-1:0] entry_wait,
    input logic [NUM_SLOTS:0] power_ok,
    input logic [NUM_SLOTS-1:0] chan_ok,
    input logic [NUM_SLOTS-1:0] entry_ok,
    input logic row_busy,
    input thb_timing_t delay_timing,
    input logic [3:0][CW-1:0] delay_sums,
    input logic [DELAY_WAITS-1:0][NUM_SLOTS-1:0][CW-1:0] delay_waits,
    input logic [1:0][CW-1:0] delay_trp
);

  localparam int unsigned NB = CFG.NUM_BANKS;
  localparam int unsigned RW = CFG.ROW_WIDTH;
  localparam int unsigned WINDOW_ACTS = 4;
  localparam int unsigned SOON_SLOTS = 3 * NUM_SLOTS - 1;
  localparam int unsigned RESET_SLOTS = 2 * NUM_SLOTS;

  // Two cycles past the longest age, so that every command from before a timing change has aged
  // out and no wait of the engine is still counting the old value.
  localparam int unsigned SETTLE_CYCLES = AGE_NEVER / NUM_SLOTS + 2;
  localparam int unsigned SETTLE_WIDTH = $clog2(SETTLE_CYCLES + 1);

  typedef logic signed [AGE_WIDTH-1:0] age_t;

  // ages of the last commands
  // The bound copy sees no row with an issued column command, so it takes the open row of the
  // addressed bank and leaves the row rule to the copies that are given the row.
  logic [NUM_SLOTS-1:0][MAX_ROW_WIDTH-1:0] column_row;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      column_row[s] = '0;
      if (ROW_GIVEN) begin
        column_row[s] = issue_col_row[s];
      end else if (32'(issue_col[s].bank) < NB) begin
        column_row[s][RW-1:0] = bank_row[issue_col[s].pc][issue_col[s].bank[$clog2(NB)-1:0]];
      end
    end
  end

  thb_timing_monitor #(
      .NB       (NB),
      .RW       (RW),
      .AGE_WIDTH(AGE_WIDTH),
      .AGE_NEVER(AGE_NEVER)
  ) u_ages (
      .clk          (clk),
      .rst_n        (rst_n),
      .timing       (timing),
      .issue_row    (issue_row),
      .issue_col    (issue_col),
      .issue_col_row(column_row),
      .bank_open    (bank_open),
      .bank_row     (bank_row),
      .power        (power)
  );

  // cycles since reset and since the last timing change
  // The waits are compared once the engine has seen no timing change, or once every command from
  // before the last change has aged out. A timing change is allowed only without traffic.
  thb_timing_t                    timing_last;
  logic                           unchanged;
  logic        [             1:0] since_reset;
  logic        [SETTLE_WIDTH-1:0] settled;
  logic                           steady;
  logic                           armed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timing_last <= timing;
      unchanged   <= 1'b1;
      since_reset <= '0;
      settled     <= '0;
    end else begin
      timing_last <= timing;
      if (since_reset != 2'd2) begin
        since_reset <= since_reset + 1'b1;
      end
      if (timing != timing_last) begin
        unchanged <= 1'b0;
        settled   <= '0;
      end else if (settled != SETTLE_WIDTH'(SETTLE_CYCLES)) begin
        settled <= settled + 1'b1;
      end
    end
  end

  assign steady = timing == timing_last;
  assign armed  = steady && (unchanged || (settled == SETTLE_WIDTH'(SETTLE_CYCLES)));

  // derived delays, one registered stage behind the registers and two behind the sums
  typedef logic [NUM_SLOTS-1:0][CW-1:0] slot_wait_t;

  function automatic slot_wait_t wait_after(input logic [CW-1:0] delay);
    slot_wait_t result;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      result[s] = (delay + CW'(s) > CW'(NUM_SLOTS)) ? delay + CW'(s) - CW'(NUM_SLOTS) : '0;
    end
    return result;
  endfunction

  function automatic slot_wait_t wait_from(input logic [CW-1:0] delay);
    slot_wait_t result;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      result[s] = (delay + CW'(s) > CW'(NUM_SLOTS)) ? delay + CW'(s) : CW'(NUM_SLOTS);
    end
    return result;
  endfunction

  function automatic slot_wait_t plus(input slot_wait_t wait_slots, input logic [CW-1:0] delay);
    slot_wait_t result;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      result[s] = wait_slots[s] + delay;
    end
    return result;
  endfunction

  logic first_stage_good;
  logic second_stage_good;

  always_comb begin
    logic        [            3:0][CW-1:0] sums;
    slot_wait_t  [DELAY_WAITS-1:0]         waits;
    thb_timing_t                           t;
    sums = {
      CW'(timing.wl) + CW'(NUM_SLOTS) + CW'(timing.twr),
      larger(CW'(timing.tccd), CW'(timing.wl) + CW'(NUM_SLOTS) + CW'(timing.twtr)),
      larger(CW'(timing.tccd), CW'(timing.trtw)),
      CW'(timing.rl) + CW'(NUM_SLOTS)
    };
    first_stage_good = (delay_timing == timing) && (delay_sums == sums);
    t = delay_timing;
    waits = {
      wait_after(CW'(t.trp)),
      wait_from(CW'(t.trp)),
      wait_after(CW'(t.trc)),
      wait_from(CW'(t.trc)),
      wait_after(CW'(t.trfcsb)),
      wait_from(CW'(t.trfcsb)),
      wait_after(CW'(t.tras)),
      wait_from(CW'(t.tras)),
      wait_after(CW'(t.trtp)),
      wait_from(CW'(t.trtp)),
      wait_after(delay_sums[3]),
      wait_from(delay_sums[3]),
      wait_after(CW'(t.trcd)),
      wait_from(CW'(t.trcd)),
      wait_after(CW'(t.trrd)),
      wait_from(CW'(t.trrd)),
      wait_after(CW'(t.trrefd)),
      wait_from(CW'(t.trrefd)),
      wait_after(CW'(t.tfaw)),
      wait_after(CW'(t.tccd)),
      wait_from(CW'(t.tccd)),
      wait_after(delay_sums[2]),
      wait_from(delay_sums[2]),
      wait_after(delay_sums[1]),
      wait_from(delay_sums[1]),
      wait_after(CW'(t.trfc)),
      wait_from(CW'(t.trfc)),
      wait_after(CW'(t.tmrd)),
      wait_from(CW'(t.tmrd)),
      wait_after(CW'(t.txp)),
      wait_from(CW'(t.txp)),
      wait_after(CW'(t.txs)),
      wait_from(CW'(t.txs)),
      wait_after(CW'(t.tcke)),
      wait_from(CW'(t.tcke)),
      wait_after(delay_sums[0]),
      wait_from(delay_sums[0]),
      plus(wait_after(CW'(t.trtp)), CW'(t.trp)),
      plus(wait_from(CW'(t.trtp)), CW'(t.trp)),
      plus(wait_after(delay_sums[3]), CW'(t.trp)),
      plus(wait_from(delay_sums[3]), CW'(t.trp))
    };
    second_stage_good = (delay_waits == waits)
                      && (delay_trp == {CW'(t.trp), CW'(t.trp) - CW'(NUM_SLOTS)});
  end

  // the reset and settle counters agree while the timing has not changed
  logic counters_good;

  assign counters_good = (settled <= SETTLE_WIDTH'(SETTLE_CYCLES)) && (!unchanged
                       || ((since_reset == 2'd2) ? (settled >= SETTLE_WIDTH'(2))
                                                 : (settled == SETTLE_WIDTH'(since_reset))));

  // waits expected from the ages
  // signed differences, kept narrow for the proof
  localparam int unsigned DIFF_WIDTH = ((CW > AGE_WIDTH) ? CW : AGE_WIDTH) + 2;

  typedef logic signed [DIFF_WIDTH-1:0] diff_t;

  function automatic logic [CW-1:0] left(input logic [CW-1:0] delay, input age_t age);
    diff_t remaining;
    remaining = diff_t'({1'b0, delay}) - diff_t'(age);
    return (remaining > 0) ? CW'(remaining) : '0;
  endfunction

  function automatic logic [CW-1:0] larger(input logic [CW-1:0] a, input logic [CW-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [CW-1:0] limit(input int unsigned index);
    return (index < NUM_SLOTS) ? CW'(index) : CW'(SOON_SLOTS);
  endfunction

  logic [CW-1:0] write_recovery;
  logic [CW-1:0] write_to_read;
  logic [CW-1:0] read_done;

  assign write_recovery = CW'(timing.wl) + CW'(NUM_SLOTS) + CW'(timing.twr);
  assign write_to_read  = CW'(timing.wl) + CW'(NUM_SLOTS) + CW'(timing.twtr);
  assign read_done      = CW'(timing.rl) + CW'(NUM_SLOTS);

  // bank rules
  logic [NUM_PC-1:0][NB-1:0] rc_good;
  logic [NUM_PC-1:0][NB-1:0] rcd_good;
  logic [NUM_PC-1:0][NB-1:0] ras_good;
  logic [NUM_PC-1:0][NB-1:0] rp_good;
  logic [NUM_PC-1:0][NB-1:0] rfcsb_good;
  logic [NUM_PC-1:0][NB-1:0] column_pre_good;
  logic [NUM_PC-1:0][NB-1:0] act_spacing_good;
  logic [NUM_PC-1:0][NB-1:0] refsb_spacing_good;
  logic [NUM_PC-1:0][NB-1:0] bank_ok_good;
  logic [NUM_PC-1:0][NB-1:0] open_good;

  always_comb begin
    for (int p = 0; p < NUM_PC; p++) begin
      for (int b = 0; b < NB; b++) begin
        logic [CW-1:0] column_pre;
        logic [CW-1:0] act_spacing;
        logic [CW-1:0] refsb_spacing;
        rc_good[p][b] = bank_rc_wait[p][b] ==
            left(CW'(timing.trc), u_ages.monitor.pc[p].bank[b].act);
        rcd_good[p][b] = bank_rcd_wait[p][b] ==
            left(CW'(timing.trcd), u_ages.monitor.pc[p].bank[b].act);
        ras_good[p][b] = bank_ras_wait[p][b] ==
            left(CW'(timing.tras), u_ages.monitor.pc[p].bank[b].act);
        rp_good[p][b] = bank_rp_wait[p][b] ==
            left(CW'(timing.trp), u_ages.monitor.pc[p].bank[b].pre);
        rfcsb_good[p][b] = bank_rfcsb_wait[p][b] ==
            left(CW'(timing.trfcsb), u_ages.monitor.pc[p].bank[b].refsb);
        column_pre = larger(
          left(
            CW'(timing.trtp), u_ages.monitor.pc[p].bank[b].rd
          ),
          left(
            write_recovery, u_ages.monitor.pc[p].bank[b].wr)
        );
        column_pre_good[p][b] = bank_column_pre_wait[p][b] == column_pre;
        act_spacing = '0;
        refsb_spacing = '0;
        for (int other = 0; other < NB; other++) begin
          if (other != b) begin
            act_spacing =
                larger(act_spacing, left(CW'(timing.trrd), u_ages.monitor.pc[p].bank[other].act));
            act_spacing = larger(act_spacing,
                                 left(CW'(timing.trrefd), u_ages.monitor.pc[p].bank[other].refsb));
            refsb_spacing = larger(refsb_spacing,
                                   left(CW'(timing.trrefd), u_ages.monitor.pc[p].bank[other].act));
            refsb_spacing = larger(
                refsb_spacing, left(CW'(timing.trrefd), u_ages.monitor.pc[p].bank[other].refsb));
          end
        end
        act_spacing_good[p][b] = bank_act_spacing_wait[p][b] == act_spacing;
        refsb_spacing_good[p][b] = bank_refsb_spacing_wait[p][b] == refsb_spacing;

        // an open bank was activated after tRP, so no precharge is pending on it
        open_good[p][b] = !u_ages.monitor.pc[p].bank[b].open
                        || (diff_t'(u_ages.monitor.pc[p].bank[b].pre) >= diff_t'({1'b0, timing.trp}));

        // each registered ok bit is the compare of its wait
        bank_ok_good[p][b] = 1'b1;
        for (int k = 0; k <= NUM_SLOTS; k++) begin
          bank_ok_good[p][b] = bank_ok_good[p][b]
                             && (bank_rc_ok[p][b][k] == (bank_rc_wait[p][b] <= limit(k))) &&
              (bank_rp_ok[p][b][k] == (bank_rp_wait[p][b] <= limit(k))) &&
              (bank_rfcsb_ok[p][b][k] == (bank_rfcsb_wait[p][b] <= limit(k)));
        end
        for (int s = 0; s < NUM_SLOTS; s++) begin
          bank_ok_good[p][b] = bank_ok_good[p][b]
              && (bank_rcd_ok[p][b][s] == (bank_rcd_wait[p][b] <= limit(s))) &&
              (bank_act_spacing_ok[p][b][s] == (bank_act_spacing_wait[p][b] <= limit(s))) &&
              (bank_refsb_spacing_ok[p][b][s] == (bank_refsb_spacing_wait[p][b] <= limit(s))) &&
              (bank_pre_ok[p][b][s] ==
               ((bank_ras_wait[p][b] <= limit(s)) && (bank_column_pre_wait[p][b] <= limit(s))));
        end
      end
    end
  end

  // pseudo-channel rules
  logic [NUM_PC-1:0] read_good;
  logic [NUM_PC-1:0] write_good;
  logic [NUM_PC-1:0] ref_good;
  logic [NUM_PC-1:0] pc_ok_good;

  always_comb begin
    for (int p = 0; p < NUM_PC; p++) begin
      read_good[p] = pc_read_wait[p] == larger(
        left(
          CW'(timing.tccd), u_ages.monitor.pc[p].column
        ),
        left(
          write_to_read, u_ages.monitor.pc[p].wr)
      );
      write_good[p] = pc_write_wait[p] == larger(
        left(
          CW'(timing.tccd), u_ages.monitor.pc[p].column
        ),
        left(
          CW'(timing.trtw), u_ages.monitor.pc[p].rd)
      );
      ref_good[p] = pc_ref_wait[p] == left(CW'(timing.trfc), u_ages.monitor.pc[p].refresh);
      pc_ok_good[p] = 1'b1;
      for (int k = 0; k <= NUM_SLOTS; k++) begin
        pc_ok_good[p] = pc_ok_good[p] && (pc_ref_ok[p][k] == (pc_ref_wait[p] <= limit(k)));
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        pc_ok_good[p] = pc_ok_good[p] && (pc_read_ok[p][s] == (pc_read_wait[p] <= limit(s))) &&
            (pc_write_ok[p][s] == (pc_write_wait[p] <= limit(s)));
      end
    end
  end

  // tFAW, the ring from its oldest entry holds the last four ACTs from the oldest
  logic [NUM_PC-1:0] faw_good;

  always_comb begin
    for (int p = 0; p < NUM_PC; p++) begin
      faw_good[p] = pc_faw_wait[p] == faw_window[p][faw_oldest[p]];
      for (int k = 0; k < WINDOW_ACTS; k++) begin
        logic [1:0] entry;
        entry = faw_oldest[p] + 2'(k);
        faw_good[p] = faw_good[p] &&
            (faw_window[p][entry] ==
             left(CW'(timing.tfaw), u_ages.monitor.pc[p].window[WINDOW_ACTS-1-k]));
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        faw_good[p] = faw_good[p] && (pc_faw_ok[p][s] == (pc_faw_wait[p] <= limit(s)));
      end
    end
  end

  // channel rules
  // The tMRD counter also holds off every command for RESET_SLOTS after reset.
  logic power_good;
  logic mode_good;
  logic entry_good;
  logic channel_ok_good;
  logic row_busy_good;

  always_comb begin
    logic [CW-1:0] reset_wait;
    logic [CW-1:0] expected;
    reset_wait = (since_reset == 2'd2) ? '0 : CW'(RESET_SLOTS - NUM_SLOTS * since_reset);
    expected = larger(left(CW'(timing.tcke), u_ages.monitor.pde),
                      left(CW'(timing.tcke), u_ages.monitor.sre));
    expected = larger(expected, left(CW'(timing.txp), u_ages.monitor.pdx));
    expected = larger(expected, left(CW'(timing.txs), u_ages.monitor.srx));
    power_good = power_wait == expected;
    mode_good = mode_wait == larger(reset_wait, left(CW'(timing.tmrd), u_ages.monitor.mrs));
    entry_good = entry_wait ==
        larger(left(write_recovery, u_ages.monitor.wr), left(read_done, u_ages.monitor.rd));
    channel_ok_good = 1'b1;
    for (int k = 0; k <= NUM_SLOTS; k++) begin
      channel_ok_good = channel_ok_good && (power_ok[k] == (power_wait <= limit(k)));
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      channel_ok_good = channel_ok_good &&
          (chan_ok[s] == ((power_wait <= limit(s)) && (mode_wait <= limit(s)))) &&
          (entry_ok[s] == (entry_wait <= limit(s)));
    end
    row_busy_good = row_busy == (u_ages.monitor.act == age_t'(NUM_SLOTS - 1));
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      // the proof holds the timing registers from reset
      check_unchanged : assert (unchanged && steady);
      check_counters : assert (counters_good);
      check_first_stage : assert ((settled == '0) || first_stage_good);
      check_second_stage : assert ((settled < SETTLE_WIDTH'(2)) || second_stage_good);
      check_rc : assert (&rc_good);
      check_rcd : assert (&rcd_good);
      check_ras : assert (&ras_good);
      check_rp : assert (&rp_good);
      check_rfcsb : assert (&rfcsb_good);
      check_column_pre : assert (&column_pre_good);
      check_act_spacing : assert (&act_spacing_good);
      check_refsb_spacing : assert (&refsb_spacing_good);
      check_bank_ok : assert (&bank_ok_good);
      check_open : assert (&open_good);
      check_read : assert (&read_good);
      check_write : assert (&write_good);
      check_ref : assert (&ref_good);
      check_pc_ok : assert (&pc_ok_good);
      check_faw : assert (&faw_good);
      check_power_wait : assert (power_good);
      check_mode_wait : assert (mode_good);
      check_entry_wait : assert (entry_good);
      check_channel_ok : assert (channel_ok_good);
      check_row_busy : assert (row_busy_good);
    end
  end
`else
  // assertions sample rst_n on the clock, the engine's flops use it asynchronously
  // verilator lint_off SYNCASYNCNET
  a_counters :
  assert property (@(posedge clk) disable iff (!rst_n) counters_good);

  a_first_stage :
  assert property (@(posedge clk) disable iff (!rst_n) steady && (settled != '0) |-> first_stage_good);

  a_second_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled >= SETTLE_WIDTH'(2)) |-> second_stage_good);

  a_rc :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> &rc_good);

  a_rcd :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> &rcd_good);

  a_ras :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> &ras_good);

  a_rp :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> &rp_good);

  a_rfcsb :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> &rfcsb_good);

  a_column_pre :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> &column_pre_good);

  a_act_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> &act_spacing_good);

  a_refsb_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> &refsb_spacing_good);

  a_bank_ok :
  assert property (@(posedge clk) disable iff (!rst_n) &bank_ok_good);

  a_open :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> &open_good);

  a_read :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> &read_good);

  a_write :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> &write_good);

  a_ref :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> &ref_good);

  a_pc_ok :
  assert property (@(posedge clk) disable iff (!rst_n) &pc_ok_good);

  a_faw :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> &faw_good);

  a_power_wait :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> power_good);

  a_mode_wait :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> mode_good);

  a_entry_wait :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> entry_good);

  a_channel_ok :
  assert property (@(posedge clk) disable iff (!rst_n) channel_ok_good);

  a_row_busy :
  assert property (@(posedge clk) disable iff (!rst_n) row_busy_good);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule

`ifndef FORMAL
// the invariants sit beside every timing engine
bind thb_timing thb_timing_invariants #(
    .CFG(CFG),
    .CW (CW)
) u_invariants (
    .clk(clk),
    .rst_n(rst_n),
    .timing(rcfg.timing),
    .issue_row(issue_row),
    .issue_col(issue_col),
    .issue_col_row('0),
    .bank_open(bank_open),
    .bank_row(bank_row),
    .power(power),
    .bank_rc_wait(bank_rc_wait),
    .bank_rp_wait(bank_rp_wait),
    .bank_rfcsb_wait(bank_rfcsb_wait),
    .bank_ras_wait(bank_ras_wait),
    .bank_column_pre_wait(bank_column_pre_wait),
    .bank_rcd_wait(bank_rcd_wait),
    .bank_act_spacing_wait(bank_act_spacing_wait),
    .bank_refsb_spacing_wait(bank_refsb_spacing_wait),
    .bank_rc_ok(bank_rc_ok),
    .bank_rp_ok(bank_rp_ok),
    .bank_rfcsb_ok(bank_rfcsb_ok),
    .bank_pre_ok(bank_pre_ok),
    .bank_rcd_ok(bank_rcd_ok),
    .bank_act_spacing_ok(bank_act_spacing_ok),
    .bank_refsb_spacing_ok(bank_refsb_spacing_ok),
    .faw_window({g_pc[1].u_pc.u_faw.window, g_pc[0].u_pc.u_faw.window}),
    .faw_oldest({g_pc[1].u_pc.u_faw.oldest, g_pc[0].u_pc.u_faw.oldest}),
    .pc_faw_wait(pc_faw_wait),
    .pc_read_wait(pc_read_wait),
    .pc_write_wait(pc_write_wait),
    .pc_ref_wait(pc_ref_wait),
    .pc_faw_ok(pc_faw_ok),
    .pc_read_ok(pc_read_ok),
    .pc_write_ok(pc_write_ok),
    .pc_ref_ok(pc_ref_ok),
    .power_wait(power_wait),
    .mode_wait(mode_wait),
    .entry_wait(entry_wait),
    .power_ok(power_ok),
    .chan_ok(chan_ok),
    .entry_ok(entry_ok),
    .row_busy(row_busy),
    .delay_timing(u_delays.timing),
    .delay_sums({
      u_delays.write_recovery, u_delays.write_to_read, u_delays.read_to_write, u_delays.read_done
    }),
    .delay_waits({
      after_rp,
      until_rp,
      after_rc,
      until_rc,
      after_rfcsb,
      until_rfcsb,
      after_ras,
      until_ras,
      after_rtp,
      until_rtp,
      after_write,
      until_write,
      after_rcd,
      until_rcd,
      after_rrd,
      until_rrd,
      after_rrefd,
      until_rrefd,
      after_faw,
      after_ccd,
      until_ccd,
      after_write_read,
      until_write_read,
      after_read_write,
      until_read_write,
      after_rfc,
      until_rfc,
      after_mrd,
      until_mrd,
      after_xp,
      until_xp,
      after_xs,
      until_xs,
      after_cke,
      until_cke,
      after_read_done,
      until_read_done,
      after_rtp_rp,
      until_rtp_rp,
      after_write_rp,
      until_write_rp
    }),
    .delay_trp({trp, trp_minus_two})
);
`endif
