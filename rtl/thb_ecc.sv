module thb_ecc
  import thb_pkg::*;
  import thb_ecc_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  thb_rcfg_t                                         rcfg,
    input  logic         [NUM_PC-1:0]                         dec_in_valid,
    input  thb_atom_t    [NUM_PC-1:0]                         dec_in,
    input  thb_dec_tag_t [NUM_PC-1:0]                         dec_in_tag,
    output logic         [NUM_PC-1:0]                         dec_out_valid,
    output thb_atom_t    [NUM_PC-1:0]                         dec_out,
    output thb_dec_tag_t [NUM_PC-1:0]                         dec_out_tag,
    output logic         [NUM_PC-1:0][CODEWORDS_PER_ATOM-1:0] dec_out_ce,
    output logic         [NUM_PC-1:0][CODEWORDS_PER_ATOM-1:0] dec_out_ue,
    input  logic         [NUM_PC-1:0][        ATOM_WIDTH-1:0] enc_data,
    input  logic         [NUM_PC-1:0][CODEWORDS_PER_ATOM-1:0] enc_poison,
    output logic         [NUM_PC-1:0][  ATOM_CHECK_WIDTH-1:0] enc_check,
    input  thb_rmw_err_t [NUM_PC-1:0]                         rmw_err,
    input  logic         [NUM_PC-1:0]                         phy_err,
    input  logic         [NUM_PC-1:0]                         par_ca,
    input  logic         [NUM_PC-1:0]                         par_wd,
    input  logic         [NUM_PC-1:0]                         par_rd,
    output thb_err_log_t                                      log,
    output thb_irq_t                                          irq_event
);

  // ECC mode is the only run-time field used here
  logic unused_rcfg;
  assign unused_rcfg = ^rcfg;

  localparam int unsigned EVENT_COUNT_WIDTH = $clog2(NUM_PC * CODEWORDS_PER_ATOM + 1);

  localparam logic [1:0] PAR_KIND_CA = 2'd1;
  localparam logic [1:0] PAR_KIND_WD = 2'd2;
  localparam logic [1:0] PAR_KIND_RD = 2'd3;

  function automatic logic [LOG_COUNT_WIDTH-1:0] saturating_add(
      input logic [LOG_COUNT_WIDTH-1:0] count, input logic [EVENT_COUNT_WIDTH-1:0] increment);
    logic [LOG_COUNT_WIDTH:0] sum;
    sum = {1'b0, count} + (LOG_COUNT_WIDTH + 1)'(increment);
    return sum[LOG_COUNT_WIDTH] ? '1 : sum[LOG_COUNT_WIDTH-1:0];
  endfunction

  logic [NUM_PC-1:0][        ATOM_WIDTH-1:0] corrected;
  logic [NUM_PC-1:0][CODEWORDS_PER_ATOM-1:0] ce_raw;
  logic [NUM_PC-1:0][CODEWORDS_PER_ATOM-1:0] ue_raw;

  // codecs
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_pc
    for (genvar word = 0; word < CODEWORDS_PER_ATOM; word++) begin : g_word
      logic [CW_CHECK_WIDTH-1:0] check;

      thb_ecc_secded_enc u_enc (
          .data (enc_data[pc][CW_DATA_WIDTH*word+:CW_DATA_WIDTH]),
          .check(check)
      );

      assign enc_check[pc][CW_CHECK_WIDTH*word+:CW_CHECK_WIDTH] =
          check ^ (enc_poison[pc][word] ? POISON : '0);

      thb_ecc_secded_dec u_dec (
          .data    (dec_in[pc].data[CW_DATA_WIDTH*word+:CW_DATA_WIDTH]),
          .check   (dec_in[pc].check[CW_CHECK_WIDTH*word+:CW_CHECK_WIDTH]),
          .data_out(corrected[pc][CW_DATA_WIDTH*word+:CW_DATA_WIDTH]),
          .ce      (ce_raw[pc][word]),
          .ue      (ue_raw[pc][word])
      );
    end
  end

  // decode stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_out_valid <= '0;
      dec_out_ce    <= '0;
      dec_out_ue    <= '0;
    end else begin
      dec_out_valid <= dec_in_valid;
      for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
        dec_out_ce[pc] <= (dec_in_valid[pc] && rcfg.ecc_enable) ? ce_raw[pc] : '0;
        dec_out_ue[pc] <= (dec_in_valid[pc] && rcfg.ecc_enable) ? ue_raw[pc] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      if (dec_in_valid[pc]) begin
        dec_out[pc].data  <= rcfg.ecc_enable ? corrected[pc] : dec_in[pc].data;
        dec_out[pc].check <= dec_in[pc].check;
        dec_out_tag[pc]   <= dec_in_tag[pc];
      end
    end
  end

  // events of the cycle
  logic          [           NUM_PC-1:0][CODEWORDS_PER_ATOM-1:0] ce_hit;
  logic          [           NUM_PC-1:0][CODEWORDS_PER_ATOM-1:0] ue_hit;
  logic          [EVENT_COUNT_WIDTH-1:0]                         ce_events;
  logic          [EVENT_COUNT_WIDTH-1:0]                         ue_events;
  logic          [EVENT_COUNT_WIDTH-1:0]                         rmw_events;
  thb_err_addr_t                                                 ce_last;
  thb_err_addr_t                                                 ue_last;
  thb_err_addr_t                                                 rmw_last;

  always_comb begin
    ce_events  = '0;
    ue_events  = '0;
    rmw_events = '0;
    ce_last    = log.ce_addr;
    ue_last    = log.ue_addr;
    rmw_last   = log.rmw_ue_addr;
    for (int unsigned pc = 0; pc < NUM_PC; pc++) begin
      for (int unsigned word = 0; word < CODEWORDS_PER_ATOM; word++) begin
        ce_hit[pc][word] = dec_out_valid[pc] && !dec_out_tag[pc].col_tag.rmw && dec_out_ce[pc][word];
        ue_hit[pc][word] = dec_out_valid[pc] && !dec_out_tag[pc].col_tag.rmw && dec_out_ue[pc][word];
        ce_events = ce_events + EVENT_COUNT_WIDTH'(ce_hit[pc][word]);
        ue_events = ue_events + EVENT_COUNT_WIDTH'(ue_hit[pc][word]);
        if (ce_hit[pc][word]) begin
          ce_last = '{
              pc: 1'(pc),
              bank: dec_out_tag[pc].bank,
              row: dec_out_tag[pc].row,
              col: dec_out_tag[pc].col,
              codeword: 2'(word)
          };
        end
        if (ue_hit[pc][word]) begin
          ue_last = '{
              pc: 1'(pc),
              bank: dec_out_tag[pc].bank,
              row: dec_out_tag[pc].row,
              col: dec_out_tag[pc].col,
              codeword: 2'(word)
          };
        end
      end
      rmw_events = rmw_events + EVENT_COUNT_WIDTH'(rmw_err[pc].valid);
      if (rmw_err[pc].valid) begin
        rmw_last = rmw_err[pc].addr;
      end
    end
  end

  // parity and PHY errors
  logic [      STAMP_WIDTH-1:0] cycle_count;
  logic [EVENT_COUNT_WIDTH-1:0] par_ca_events;
  logic [EVENT_COUNT_WIDTH-1:0] par_wd_events;
  logic [EVENT_COUNT_WIDTH-1:0] par_rd_events;
  logic [EVENT_COUNT_WIDTH-1:0] phy_err_events;
  logic [                  1:0] par_kind;
  logic [           NUM_PC-1:0] par_pc;

  assign par_ca_events  = EVENT_COUNT_WIDTH'($countones(par_ca));
  assign par_wd_events  = EVENT_COUNT_WIDTH'($countones(par_wd));
  assign par_rd_events  = EVENT_COUNT_WIDTH'($countones(par_rd));
  assign phy_err_events = EVENT_COUNT_WIDTH'($countones(phy_err));

  always_comb begin
    if (|par_ca) begin
      par_kind = PAR_KIND_CA;
      par_pc   = par_ca;
    end else if (|par_wd) begin
      par_kind = PAR_KIND_WD;
      par_pc   = par_wd;
    end else begin
      par_kind = PAR_KIND_RD;
      par_pc   = par_rd;
    end
  end

  // logs and interrupt events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log         <= '0;
      irq_event   <= '0;
      cycle_count <= '0;
    end else begin
      cycle_count      <= cycle_count + 1'b1;

      log.ce_count     <= saturating_add(log.ce_count, ce_events);
      log.ue_count     <= saturating_add(log.ue_count, ue_events);
      log.rmw_ue_count <= saturating_add(log.rmw_ue_count, rmw_events);
      log.ce_addr      <= ce_last;
      log.ue_addr      <= ue_last;
      log.rmw_ue_addr  <= rmw_last;

      log.par_ca_count <= saturating_add(log.par_ca_count, par_ca_events);
      log.par_wd_count <= saturating_add(log.par_wd_count, par_wd_events);
      log.par_rd_count <= saturating_add(log.par_rd_count, par_rd_events);
      if (!log.par_first_valid && (|{par_ca, par_wd, par_rd})) begin
        log.par_first_valid <= 1'b1;
        log.par_first_kind  <= par_kind;
        log.par_first_pc    <= par_pc;
        log.par_first_stamp <= cycle_count;
      end

      log.phy_err_count <= saturating_add(log.phy_err_count, phy_err_events);
      log.phy_err_pc    <= log.phy_err_pc | phy_err;

      irq_event         <= '0;
      irq_event.ce      <= |ce_hit;
      irq_event.ue      <= |ue_hit;
      irq_event.rmw_ue  <= |rmw_events;
      irq_event.par_ca  <= |par_ca;
      irq_event.par_wd  <= |par_wd;
      irq_event.par_rd  <= |par_rd;
      irq_event.phy_err <= |phy_err;
    end
  end

  // assertions
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_assert
    a_tag_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_in_valid[pc] |-> 32'(dec_in_tag[pc].bank) < CFG.NUM_BANKS &&
            {1'b0, dec_in_tag[pc].row} < (16'd1 << CFG.ROW_WIDTH));
    a_flags_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n) (dec_out_ce[pc] & dec_out_ue[pc]) == '0);
    a_flags_need_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        !dec_out_valid[pc] |-> (dec_out_ce[pc] == '0 && dec_out_ue[pc] == '0));
  end

endmodule
