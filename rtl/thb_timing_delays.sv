module thb_timing_delays
  import thb_pkg::*;
#(
    parameter int unsigned CW = LONG_TIMING_WIDTH + 1
) (
    input logic clk,
    input logic rst_n,
    input thb_timing_t registers,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_rp,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_rp,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_rc,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_rc,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_rfcsb,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_rfcsb,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_ras,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_ras,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_rtp,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_rtp,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_write,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_write,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_rcd,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_rcd,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_rrd,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_rrd,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_rrefd,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_rrefd,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_faw,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_ccd,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_ccd,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_write_read,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_write_read,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_read_write,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_read_write,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_rfc,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_rfc,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_mrd,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_mrd,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_xp,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_xp,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_xs,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_xs,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_cke,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_cke,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_read_done,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_read_done,
    output logic [CW-1:0] trp,
    output logic [CW-1:0] trp_minus_two,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_rtp_rp,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_rtp_rp,
    output logic [NUM_SLOTS-1:0][CW-1:0] after_write_rp,
    output logic [NUM_SLOTS-1:0][CW-1:0] until_write_rp
);

  typedef logic [NUM_SLOTS-1:0][CW-1:0] slot_wait_t;

  // wait left after a command in slot s, counted from slot 0 of the next cycle
  function automatic slot_wait_t wait_after(input logic [CW-1:0] delay);
    slot_wait_t result;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      logic [CW-1:0] total;
      total     = delay + CW'(s);
      result[s] = (total > CW'(NUM_SLOTS)) ? total - CW'(NUM_SLOTS) : '0;
    end
    return result;
  endfunction

  // the same wait counted from slot 0 of the cycle of the command
  function automatic slot_wait_t wait_from(input logic [CW-1:0] delay);
    slot_wait_t result;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      logic [CW-1:0] total;
      total     = delay + CW'(s);
      result[s] = (total > CW'(NUM_SLOTS)) ? total : CW'(NUM_SLOTS);
    end
    return result;
  endfunction

  // every until is two slots above its wait, from reset on
  localparam slot_wait_t UNTIL_ZERO = {NUM_SLOTS{CW'(NUM_SLOTS)}};

  function automatic slot_wait_t plus(input slot_wait_t wait_slots, input logic [CW-1:0] delay);
    slot_wait_t result;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      result[s] = wait_slots[s] + delay;
    end
    return result;
  endfunction

  function automatic logic [CW-1:0] larger(input logic [CW-1:0] a, input logic [CW-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // derived delays
  // These are registered in two stages to take the adders off the issue path. After reset they are
  // zero until the second cycle, so the tMRD counter starts RESET_SLOTS out and no command is legal
  // before then. Timing registers change only while the controller is disabled, so no later lag is
  // seen.
  logic [CW-1:0] write_recovery;
  logic [CW-1:0] write_to_read;
  logic [CW-1:0] read_to_write;
  logic [CW-1:0] read_done;
  // the sums take RL, WL, tWR and tWTR straight from the registers, and tREFI is not needed here
  // verilator lint_off UNUSEDSIGNAL
  thb_timing_t timing;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_recovery <= '0;
      write_to_read  <= '0;
      read_to_write  <= '0;
      read_done      <= '0;
      timing         <= '0;
    end else begin
      write_recovery <= CW'(registers.wl) + CW'(NUM_SLOTS) + CW'(registers.twr);
      write_to_read <= larger(
          CW'(registers.tccd), CW'(registers.wl) + CW'(NUM_SLOTS) + CW'(registers.twtr)
      );
      read_to_write <= larger(CW'(registers.tccd), CW'(registers.trtw));
      read_done <= CW'(registers.rl) + CW'(NUM_SLOTS);
      timing <= registers;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_rp         <= '0;
      until_rp         <= UNTIL_ZERO;
      after_rc         <= '0;
      until_rc         <= UNTIL_ZERO;
      after_rfcsb      <= '0;
      until_rfcsb      <= UNTIL_ZERO;
      after_ras        <= '0;
      until_ras        <= UNTIL_ZERO;
      after_rtp        <= '0;
      until_rtp        <= UNTIL_ZERO;
      after_write      <= '0;
      until_write      <= UNTIL_ZERO;
      after_rcd        <= '0;
      until_rcd        <= UNTIL_ZERO;
      after_rrd        <= '0;
      until_rrd        <= UNTIL_ZERO;
      after_rrefd      <= '0;
      until_rrefd      <= UNTIL_ZERO;
      after_faw        <= '0;
      after_ccd        <= '0;
      until_ccd        <= UNTIL_ZERO;
      after_write_read <= '0;
      until_write_read <= UNTIL_ZERO;
      after_read_write <= '0;
      until_read_write <= UNTIL_ZERO;
      after_rfc        <= '0;
      until_rfc        <= UNTIL_ZERO;
      after_mrd        <= '0;
      until_mrd        <= UNTIL_ZERO;
      after_xp         <= '0;
      until_xp         <= UNTIL_ZERO;
      after_xs         <= '0;
      until_xs         <= UNTIL_ZERO;
      after_cke        <= '0;
      until_cke        <= UNTIL_ZERO;
      after_read_done  <= '0;
      until_read_done  <= UNTIL_ZERO;
      trp              <= '0;
    end else begin
      after_rp         <= wait_after(CW'(timing.trp));
      until_rp         <= wait_from(CW'(timing.trp));
      after_rc         <= wait_after(CW'(timing.trc));
      until_rc         <= wait_from(CW'(timing.trc));
      after_rfcsb      <= wait_after(CW'(timing.trfcsb));
      until_rfcsb      <= wait_from(CW'(timing.trfcsb));
      after_ras        <= wait_after(CW'(timing.tras));
      until_ras        <= wait_from(CW'(timing.tras));
      after_rtp        <= wait_after(CW'(timing.trtp));
      until_rtp        <= wait_from(CW'(timing.trtp));
      after_write      <= wait_after(write_recovery);
      until_write      <= wait_from(write_recovery);
      after_rcd        <= wait_after(CW'(timing.trcd));
      until_rcd        <= wait_from(CW'(timing.trcd));
      after_rrd        <= wait_after(CW'(timing.trrd));
      until_rrd        <= wait_from(CW'(timing.trrd));
      after_rrefd      <= wait_after(CW'(timing.trrefd));
      until_rrefd      <= wait_from(CW'(timing.trrefd));
      after_faw        <= wait_after(CW'(timing.tfaw));
      after_ccd        <= wait_after(CW'(timing.tccd));
      until_ccd        <= wait_from(CW'(timing.tccd));
      after_write_read <= wait_after(write_to_read);
      until_write_read <= wait_from(write_to_read);
      after_read_write <= wait_after(read_to_write);
      until_read_write <= wait_from(read_to_write);
      after_rfc        <= wait_after(CW'(timing.trfc));
      until_rfc        <= wait_from(CW'(timing.trfc));
      after_mrd        <= wait_after(CW'(timing.tmrd));
      until_mrd        <= wait_from(CW'(timing.tmrd));
      after_xp         <= wait_after(CW'(timing.txp));
      until_xp         <= wait_from(CW'(timing.txp));
      after_xs         <= wait_after(CW'(timing.txs));
      until_xs         <= wait_from(CW'(timing.txs));
      after_cke        <= wait_after(CW'(timing.tcke));
      until_cke        <= wait_from(CW'(timing.tcke));
      after_read_done  <= wait_after(read_done);
      until_read_done  <= wait_from(read_done);
      trp              <= CW'(timing.trp);
    end
  end

  // tRP terms of the auto-precharge

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trp_minus_two  <= '0 - CW'(NUM_SLOTS);
      after_rtp_rp   <= '0;
      until_rtp_rp   <= UNTIL_ZERO;
      after_write_rp <= '0;
      until_write_rp <= UNTIL_ZERO;
    end else begin
      trp_minus_two  <= CW'(timing.trp) - CW'(NUM_SLOTS);
      after_rtp_rp   <= plus(wait_after(CW'(timing.trtp)), CW'(timing.trp));
      until_rtp_rp   <= plus(wait_from(CW'(timing.trtp)), CW'(timing.trp));
      after_write_rp <= plus(wait_after(write_recovery), CW'(timing.trp));
      until_write_rp <= plus(wait_from(write_recovery), CW'(timing.trp));
    end
  end

endmodule
