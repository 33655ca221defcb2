module thb_timing_channel
  import thb_pkg::*;
#(
    parameter int unsigned CW          = LONG_TIMING_WIDTH + 1,
    parameter int unsigned SOON_SLOTS  = 5,
    parameter int unsigned RESET_SLOTS = 4
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  thb_row_slot_t [NUM_SLOTS-1:0]         issue_row,
    input  thb_col_slot_t [NUM_SLOTS-1:0]         issue_col,
    input  logic          [NUM_SLOTS-1:0][CW-1:0] after_cke,
    input  logic          [NUM_SLOTS-1:0][CW-1:0] after_xs,
    input  logic          [NUM_SLOTS-1:0][CW-1:0] after_xp,
    input  logic          [NUM_SLOTS-1:0][CW-1:0] after_mrd,
    input  logic          [NUM_SLOTS-1:0][CW-1:0] after_write,
    input  logic          [NUM_SLOTS-1:0][CW-1:0] after_read_done,
    input  logic          [NUM_SLOTS-1:0][CW-1:0] until_cke,
    input  logic          [NUM_SLOTS-1:0][CW-1:0] until_xs,
    input  logic          [NUM_SLOTS-1:0][CW-1:0] until_xp,
    input  logic          [NUM_SLOTS-1:0][CW-1:0] until_mrd,
    input  logic          [NUM_SLOTS-1:0][CW-1:0] until_write,
    input  logic          [NUM_SLOTS-1:0][CW-1:0] until_read_done,
    output thb_power_e                            power,
    output logic                                  row_busy,
    output logic          [NUM_SLOTS-1:0]         chan_ok,
    output logic          [  NUM_SLOTS:0]         power_ok,
    output logic          [NUM_SLOTS-1:0]         entry_ok,
    output logic          [       CW-1:0]         power_wait,
    output logic          [       CW-1:0]         mode_wait,
    output logic          [       CW-1:0]         entry_wait
);

  function automatic logic [CW-1:0] larger(input logic [CW-1:0] a, input logic [CW-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // issue decode
  logic       [NUM_SLOTS-1:0] mrs_hit;
  logic       [NUM_SLOTS-1:0] pdx_hit;
  logic       [NUM_SLOTS-1:0] srx_hit;
  logic       [NUM_SLOTS-1:0] entry_hit;
  logic       [NUM_SLOTS-1:0] read_any_hit;
  logic       [NUM_SLOTS-1:0] write_any_hit;
  logic       [NUM_SLOTS-1:0] mode_ok;
  thb_power_e                 power_next;

  always_comb begin
    power_next = power;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      mrs_hit[s]       = issue_col[s].cmd == COL_MRS;
      pdx_hit[s]       = issue_row[s].cmd == ROW_PDX;
      srx_hit[s]       = issue_row[s].cmd == ROW_SRX;
      entry_hit[s]     = (issue_row[s].cmd == ROW_PDE) || (issue_row[s].cmd == ROW_SRE);
      read_any_hit[s]  = (issue_col[s].cmd == COL_RD) || (issue_col[s].cmd == COL_RDA);
      write_any_hit[s] = (issue_col[s].cmd == COL_WR) || (issue_col[s].cmd == COL_WRA);
      case (issue_row[s].cmd)
        ROW_PDE: power_next = PWR_POWER_DOWN;
        ROW_SRE: power_next = PWR_SELF_REF;
        ROW_PDX, ROW_SRX: power_next = PWR_ACTIVE;
        default: ;
      endcase
    end
  end

  // power-state exits, tXP and tXS before anything and tCKE before the exit itself
  thb_timing_counter #(
      .WIDTH      (CW),
      .NUM_OPTIONS(3 * NUM_SLOTS),
      .NUM_LIMITS (NUM_SLOTS + 1),
      .SOON_SLOTS (SOON_SLOTS)
  ) u_power (
      .clk              (clk),
      .rst_n            (rst_n),
      .option_wait      ({after_cke, after_xs, after_xp}),
      .option_fits      ('0),
      .option_wait_last ({after_cke, after_xs, after_xp}),
      .option_until_last({until_cke, until_xs, until_xp}),
      .option_hit       ({entry_hit, srx_hit, pdx_hit}),
      .wait_slots       (power_wait),
      .ok               (power_ok)
  );

  // tMRD and the reset wait before anything
  thb_timing_counter #(
      .WIDTH      (CW),
      .NUM_OPTIONS(NUM_SLOTS),
      .NUM_LIMITS (NUM_SLOTS),
      .SOON_SLOTS (SOON_SLOTS),
      .RESET_WAIT (RESET_SLOTS)
  ) u_mode (
      .clk              (clk),
      .rst_n            (rst_n),
      .option_wait      (after_mrd),
      .option_fits      ('0),
      .option_wait_last (after_mrd),
      .option_until_last(until_mrd),
      .option_hit       (mrs_hit),
      .wait_slots       (mode_wait),
      .ok               (mode_ok)
  );

  assign chan_ok = power_ok[NUM_SLOTS-1:0] & mode_ok;

  // read data and write recovery done before PDE and SRE
  // Both pseudo-channels can place a column command in one cycle, so the pairs are options of their
  // own, each holding the later of its two waits.
  localparam int unsigned ENTRY_OPTIONS = 8;

  logic [ENTRY_OPTIONS-1:0][CW-1:0] entry_option_wait;
  logic [ENTRY_OPTIONS-1:0][CW-1:0] entry_option_until;
  logic [ENTRY_OPTIONS-1:0]         entry_option_hit;

  always_comb begin
    logic [NUM_SLOTS-1:0] read_only;
    logic [NUM_SLOTS-1:0] write_only;
    logic [NUM_SLOTS-1:0] column_any;
    column_any = read_any_hit | write_any_hit;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      read_only[s]  = read_any_hit[s] && !column_any[NUM_SLOTS-1-s];
      write_only[s] = write_any_hit[s] && !column_any[NUM_SLOTS-1-s];
    end
    entry_option_wait = {
      larger(after_write[0], after_write[1]),
      larger(after_write[0], after_read_done[1]),
      larger(after_read_done[0], after_write[1]),
      larger(after_read_done[0], after_read_done[1]),
      after_write,
      after_read_done
    };
    entry_option_until = {
      larger(until_write[0], until_write[1]),
      larger(until_write[0], until_read_done[1]),
      larger(until_read_done[0], until_write[1]),
      larger(until_read_done[0], until_read_done[1]),
      until_write,
      until_read_done
    };
    entry_option_hit = {
      write_any_hit[0] && write_any_hit[1],
      write_any_hit[0] && read_any_hit[1],
      read_any_hit[0] && write_any_hit[1],
      read_any_hit[0] && read_any_hit[1],
      write_only,
      read_only
    };
  end

  thb_timing_counter #(
      .WIDTH      (CW),
      .NUM_OPTIONS(ENTRY_OPTIONS),
      .NUM_LIMITS (NUM_SLOTS),
      .SOON_SLOTS (SOON_SLOTS)
  ) u_entry (
      .clk              (clk),
      .rst_n            (rst_n),
      .option_wait      (entry_option_wait),
      .option_fits      ('0),
      .option_wait_last (entry_option_wait),
      .option_until_last(entry_option_until),
      .option_hit       (entry_option_hit),
      .wait_slots       (entry_wait),
      .ok               (entry_ok)
  );

  // an ACT in slot 1 also holds row slot 0 of the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power    <= PWR_ACTIVE;
      row_busy <= 1'b0;
    end else begin
      power    <= power_next;
      row_busy <= issue_row[NUM_SLOTS-1].cmd == ROW_ACT;
    end
  end

endmodule
