module thb_init_seq
  import thb_pkg::*;
#(
    parameter int unsigned COUNT_WIDTH = 24
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              start,
    input  logic                                              shutdown,
    input  logic          [ COUNT_WIDTH-1:0]                  reset_hold,
    input  logic          [ COUNT_WIDTH-1:0]                  power_up,
    input  logic          [TIMING_WIDTH-1:0]                  txp,
    input  logic          [      NUM_MR-1:0]                  mr_enable,
    input  logic          [      NUM_MR-1:0][MR_OP_WIDTH-1:0] mr_value,
    input  logic                                              phy_ready,
    output logic                                              dram_rst_n,
    output logic                                              init_cke,
    output thb_row_cand_t                                     init_row,
    output thb_col_cand_t                                     init_col,
    input  logic                                              init_row_issue,
    input  logic                                              init_col_issue,
    output logic                                              init_done,
    output logic                                              done_event
);

  typedef enum logic [3:0] {
    IS_IDLE,
    IS_RESET,
    IS_PHY,
    IS_POWER_UP,
    IS_CKE_WAIT,
    IS_PREA0,
    IS_PREA1,
    IS_MRS,
    IS_DONE,
    IS_STOPPED
  } state_e;

  state_e                      state;
  logic   [   COUNT_WIDTH-1:0] count;
  logic   [        NUM_MR-1:0] mr_pending;
  logic   [MR_INDEX_WIDTH-1:0] mr_index;
  logic                        stop;
  logic                        row_waiting;
  logic                        col_waiting;

  // lowest pending mode register
  always_comb begin
    mr_index = '0;
    for (int index = NUM_MR - 1; index >= 0; index--) begin
      if (mr_pending[index]) begin
        mr_index = MR_INDEX_WIDTH'(index);
      end
    end
  end

  // A command already offered is withdrawn at shutdown, because the sequence stops where it is.
  assign stop = shutdown && !(state inside {IS_IDLE, IS_DONE, IS_STOPPED});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= IS_IDLE;
      count <= '0;
      mr_pending <= '0;
      dram_rst_n <= 1'b0;
      init_cke <= 1'b0;
      init_done <= 1'b0;
    end else if (stop) begin
      state <= IS_STOPPED;
    end else begin
      case (state)
        IS_IDLE: begin
          if (start && !shutdown) begin
            state <= IS_RESET;
            count <= reset_hold;
          end
        end
        IS_RESET: begin
          if (count > COUNT_WIDTH'(1)) begin
            count <= count - 1'b1;
          end else begin
            state <= IS_PHY;
            dram_rst_n <= 1'b1;
          end
        end
        IS_PHY: begin
          if (phy_ready) begin
            state <= IS_POWER_UP;
            count <= power_up;
          end
        end
        IS_POWER_UP: begin
          if (count > COUNT_WIDTH'(1)) begin
            count <= count - 1'b1;
          end else begin
            state <= IS_CKE_WAIT;
            init_cke <= 1'b1;
            count <= (COUNT_WIDTH'(txp) + 1'b1) >> 1;
          end
        end
        IS_CKE_WAIT: begin
          if (count > COUNT_WIDTH'(1)) begin
            count <= count - 1'b1;
          end else begin
            state <= IS_PREA0;
          end
        end
        IS_PREA0: begin
          if (init_row_issue) begin
            state <= IS_PREA1;
          end
        end
        IS_PREA1: begin
          if (done_event) begin
            state <= IS_DONE;
            init_done <= 1'b1;
          end else if (init_row_issue) begin
            state <= IS_MRS;
            mr_pending <= mr_enable;
          end
        end
        IS_MRS: begin
          if (done_event) begin
            state <= IS_DONE;
            init_done <= 1'b1;
          end
          if (init_col_issue) begin
            mr_pending[mr_index] <= 1'b0;
          end
        end
        IS_DONE, IS_STOPPED: begin
          state <= state;
        end
        default: begin
          state <= IS_IDLE;
        end
      endcase
    end
  end

  assign done_event = !stop && ((state == IS_PREA1 && init_row_issue && mr_enable == '0) ||
      (state == IS_MRS && init_col_issue && (mr_pending & ~(NUM_MR'(1) << mr_index)) == '0));

  // candidates
  always_comb begin
    init_row = '0;
    init_row.cmd = ROW_NOP;
    if (state == IS_PREA0 || state == IS_PREA1) begin
      init_row.valid = !stop;
      init_row.cmd = ROW_PREA;
      init_row.pc = state == IS_PREA1;
    end
  end

  always_comb begin
    init_col = '0;
    init_col.cmd = COL_NOP;
    if (state == IS_MRS) begin
      init_col.valid = !stop;
      init_col.cmd   = COL_MRS;
      init_col.bank  = MAX_BANK_WIDTH'(mr_index);
      init_col.mr_op = mr_value[mr_index];
    end
  end

  // assertion helpers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_waiting <= 1'b0;
      col_waiting <= 1'b0;
    end else begin
      row_waiting <= init_row.valid && !init_row_issue && !shutdown;
      col_waiting <= init_col.valid && !init_col_issue && !shutdown;
    end
  end

  row_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n) row_waiting && !stop |-> $stable(init_row));

  col_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n) col_waiting && !stop |-> $stable(init_col));

  one_bus_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_row.valid && init_col.valid));

  cke_after_reset_release :
  assert property (@(posedge clk) disable iff (!rst_n) init_cke |-> dram_rst_n);

  // The timing engine holds no wait when init offers its PREAs, and no other row command is offered
  // before init is done, so each PREA issues in the cycle it is offered.
  prea_issues_when_offered :
  assert property (@(posedge clk) disable iff (!rst_n) init_row.valid |-> init_row_issue);

endmodule
