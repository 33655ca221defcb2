module thb_top
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT,
    parameter type axi_req_t = thb_axi_req_t,
    parameter type axi_rsp_t = thb_axi_rsp_t,
    parameter type apb_req_t = thb_apb_req_t,
    parameter type apb_rsp_t = thb_apb_rsp_t,
    parameter type phy_req_t = thb_phy_req_t,
    parameter type phy_rsp_t = thb_phy_rsp_t
) (
    input  logic     clk,
    input  logic     rst_n,
    input  axi_req_t axi_req,
    output axi_rsp_t axi_rsp,
    input  apb_req_t apb_req,
    output apb_rsp_t apb_rsp,
    output phy_req_t phy_req,
    input  phy_rsp_t phy_rsp,
    output logic     irq
);

  localparam int unsigned NB = CFG.NUM_BANKS;
  localparam int unsigned RW = CFG.ROW_WIDTH;

  // configuration and status
  thb_rcfg_t                                                           rcfg;
  logic                                                                init_done;
  logic                                                                init_cke;
  logic                                                                dram_rst_n;
  thb_ref_stat_t                                                       ref_stat;
  thb_err_log_t                                                        err_log;
  thb_irq_t                                                            ecc_irq;
  thb_irq_t                                                            ref_irq;

  // front end to schedulers
  thb_rd_req_t                                                         rd_req;
  logic          [         NUM_PC-1:0]                                 rd_req_valid;
  logic          [         NUM_PC-1:0]                                 rd_req_ready;
  thb_wr_req_t                                                         wr_req;
  logic          [         NUM_PC-1:0]                                 wr_req_valid;
  logic          [         NUM_PC-1:0]                                 wr_req_ready;
  thb_fwd_t      [         NUM_PC-1:0]                                 fwd;
  logic          [         NUM_PC-1:0]                                 fwd_ready;
  logic          [WDB_COUNT_WIDTH-1:0]                                 wdb_count;
  logic                                                                fe_idle;
  logic          [         NUM_PC-1:0]                                 sched_idle;
  logic                                                                dp_idle;

  // WDB read port and release
  logic                                                                wdb_rd_valid;
  logic          [  WDB_IDX_WIDTH-1:0]                                 wdb_rd_slot;
  logic                                                                wdb_rd_ready;
  logic                                                                wdb_rd_data_valid;
  thb_wdb_line_t                                                       wdb_rd_data;
  logic                                                                wdb_release_valid;
  logic          [  WDB_IDX_WIDTH-1:0]                                 wdb_release_slot;

  // read lines into the ROB
  thb_rd_line_t  [         NUM_PC-1:0]                                 rd_line;

  // candidates, legality and issue
  thb_row_cand_t [   NUM_ROW_CAND-1:0]                                 row_cand;
  thb_col_cand_t [   NUM_COL_CAND-1:0]                                 col_cand;
  logic          [   NUM_ROW_CAND-1:0][         NUM_SLOTS-1:0]         row_ok;
  logic          [   NUM_COL_CAND-1:0][         NUM_SLOTS-1:0]         col_ok;
  logic          [       NUM_CAND-1:0][          NUM_CAND-1:0]         pair_cross;
  logic          [   NUM_ROW_CAND-1:0][      NUM_COL_CAND-1:0]         pair_same;
  logic          [   NUM_ROW_CAND-1:0]                                 row_issue;
  logic          [   NUM_COL_CAND-1:0]                                 col_issue;
  thb_row_slot_t [      NUM_SLOTS-1:0]                                 issue_row;
  thb_col_slot_t [      NUM_SLOTS-1:0]                                 issue_col;

  // bank state and blocks
  logic          [         NUM_PC-1:0][                NB-1:0]         bank_open;
  logic          [         NUM_PC-1:0][                NB-1:0][RW-1:0] bank_row;
  logic          [         NUM_PC-1:0][                NB-1:0]         act_soon;
  logic          [         NUM_PC-1:0][                NB-1:0]         ref_block;
  logic          [         NUM_PC-1:0]                                 act_hold;
  thb_row_cand_t [         NUM_PC-1:0]                                 sched_act;
  logic          [         NUM_PC-1:0][                NB-1:0]         bank_queued;

  // write staging
  thb_stg_load_t [         NUM_PC-1:0]                                 stg_load;
  logic          [         NUM_PC-1:0][     STAGES_PER_PC-1:0]         stg_idle;
  logic          [         NUM_PC-1:0][     STAGES_PER_PC-1:0]         stg_ready;

  // decoder and encoder
  logic          [         NUM_PC-1:0]                                 dec_in_valid;
  thb_atom_t     [         NUM_PC-1:0]                                 dec_in;
  thb_dec_tag_t  [         NUM_PC-1:0]                                 dec_in_tag;
  logic          [         NUM_PC-1:0]                                 dec_out_valid;
  thb_atom_t     [         NUM_PC-1:0]                                 dec_out;
  thb_dec_tag_t  [         NUM_PC-1:0]                                 dec_out_tag;
  logic          [         NUM_PC-1:0][CODEWORDS_PER_ATOM-1:0]         dec_out_ce;
  logic          [         NUM_PC-1:0][CODEWORDS_PER_ATOM-1:0]         dec_out_ue;
  logic          [         NUM_PC-1:0][        ATOM_WIDTH-1:0]         enc_data;
  logic          [         NUM_PC-1:0][CODEWORDS_PER_ATOM-1:0]         enc_poison;
  logic          [         NUM_PC-1:0][  ATOM_CHECK_WIDTH-1:0]         enc_check;
  thb_rmw_err_t  [         NUM_PC-1:0]                                 rmw_err;
  logic          [         NUM_PC-1:0]                                 phy_err;

  thb_axi_fe #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_fe (
      .clk              (clk),
      .rst_n            (rst_n),
      .axi_req          (axi_req),
      .axi_rsp          (axi_rsp),
      .rcfg             (rcfg),
      .init_done        (init_done),
      .shutdown         (ref_stat.shutdown),
      .rd_req           (rd_req),
      .rd_req_valid     (rd_req_valid),
      .rd_req_ready     (rd_req_ready),
      .wr_req           (wr_req),
      .wr_req_valid     (wr_req_valid),
      .wr_req_ready     (wr_req_ready),
      .fwd              (fwd),
      .fwd_ready        (fwd_ready),
      .wdb_count        (wdb_count),
      .wdb_rd_valid     (wdb_rd_valid),
      .wdb_rd_slot      (wdb_rd_slot),
      .wdb_rd_ready     (wdb_rd_ready),
      .wdb_rd_data_valid(wdb_rd_data_valid),
      .wdb_rd_data      (wdb_rd_data),
      .wdb_release_valid(wdb_release_valid),
      .wdb_release_slot (wdb_release_slot),
      .rd_line          (rd_line),
      .idle             (fe_idle)
  );

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_sched
    thb_sched #(
        .CFG     (CFG),
        .PC      (pc),
        .rd_req_t(thb_rd_req_t),
        .wr_req_t(thb_wr_req_t)
    ) u_sched (
        .clk         (clk),
        .rst_n       (rst_n),
        .rcfg        (rcfg),
        .rd_req      (rd_req),
        .rd_req_valid(rd_req_valid[pc]),
        .rd_req_ready(rd_req_ready[pc]),
        .wr_req      (wr_req),
        .wr_req_valid(wr_req_valid[pc]),
        .wr_req_ready(wr_req_ready[pc]),
        .fwd         (fwd[pc]),
        .fwd_ready   (fwd_ready[pc]),
        .wdb_count   (wdb_count),
        .bank_open   (bank_open[pc]),
        .bank_row    (bank_row[pc]),
        .act_soon    (act_soon[pc]),
        .ref_block   (ref_block[pc]),
        .act_cand    (sched_act[pc]),
        .pre_cand    (row_cand[2*pc+1]),
        .col_cand    (col_cand[pc]),
        .act_issue   (row_issue[2*pc]),
        .pre_issue   (row_issue[2*pc+1]),
        .col_issue   (col_issue[pc]),
        .stg_load    (stg_load[pc]),
        .stg_idle    (stg_idle[pc]),
        .stg_ready   (stg_ready[pc]),
        .bank_queued (bank_queued[pc]),
        .idle        (sched_idle[pc])
    );
  end

  // an urgent REFSB holds back every scheduler ACT of its pseudo-channel
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_act_hold
    thb_row_cand_t act_offer;

    always_comb begin
      act_offer = sched_act[pc];
      act_offer.valid = sched_act[pc].valid && !act_hold[pc];
    end

    assign row_cand[2*pc] = act_offer;
  end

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

  thb_refresh #(
      .CFG(CFG)
  ) u_refresh (
      .clk        (clk),
      .rst_n      (rst_n),
      .rcfg       (rcfg),
      .init_done  (init_done),
      .temp       (phy_rsp.temp),
      .cattrip    (phy_rsp.cattrip),
      .bank_open  (bank_open),
      .bank_queued(bank_queued),
      .fe_idle    (fe_idle),
      .sched_idle (sched_idle),
      .dp_idle    (dp_idle),
      .ref_block  (ref_block),
      .act_hold   (act_hold),
      .maint_cand (row_cand[RC_MAINT]),
      .maint_issue(row_issue[RC_MAINT]),
      .stat       (ref_stat),
      .irq_event  (ref_irq)
  );

  thb_cmd_path #(
      .CFG      (CFG),
      .phy_req_t(phy_req_t),
      .phy_rsp_t(phy_rsp_t)
  ) u_cmd_path (
      .clk              (clk),
      .rst_n            (rst_n),
      .rcfg             (rcfg),
      .dram_rst_n       (dram_rst_n),
      .init_cke         (init_cke),
      .row_cand         (row_cand),
      .col_cand         (col_cand),
      .row_ok           (row_ok),
      .col_ok           (col_ok),
      .pair_cross       (pair_cross),
      .pair_same        (pair_same),
      .row_issue        (row_issue),
      .col_issue        (col_issue),
      .issue_row        (issue_row),
      .issue_col        (issue_col),
      .phy_req          (phy_req),
      .phy_rsp          (phy_rsp),
      .stg_load         (stg_load),
      .stg_idle         (stg_idle),
      .stg_ready        (stg_ready),
      .wdb_rd_valid     (wdb_rd_valid),
      .wdb_rd_slot      (wdb_rd_slot),
      .wdb_rd_ready     (wdb_rd_ready),
      .wdb_rd_data_valid(wdb_rd_data_valid),
      .wdb_rd_data      (wdb_rd_data),
      .wdb_release_valid(wdb_release_valid),
      .wdb_release_slot (wdb_release_slot),
      .rd_line          (rd_line),
      .dec_in_valid     (dec_in_valid),
      .dec_in           (dec_in),
      .dec_in_tag       (dec_in_tag),
      .dec_out_valid    (dec_out_valid),
      .dec_out          (dec_out),
      .dec_out_tag      (dec_out_tag),
      .dec_out_ce       (dec_out_ce),
      .dec_out_ue       (dec_out_ue),
      .enc_data         (enc_data),
      .enc_poison       (enc_poison),
      .enc_check        (enc_check),
      .rmw_err          (rmw_err),
      .phy_err          (phy_err),
      .idle             (dp_idle)
  );

  thb_ecc #(
      .CFG(CFG)
  ) u_ecc (
      .clk          (clk),
      .rst_n        (rst_n),
      .rcfg         (rcfg),
      .dec_in_valid (dec_in_valid),
      .dec_in       (dec_in),
      .dec_in_tag   (dec_in_tag),
      .dec_out_valid(dec_out_valid),
      .dec_out      (dec_out),
      .dec_out_tag  (dec_out_tag),
      .dec_out_ce   (dec_out_ce),
      .dec_out_ue   (dec_out_ue),
      .enc_data     (enc_data),
      .enc_poison   (enc_poison),
      .enc_check    (enc_check),
      .rmw_err      (rmw_err),
      .phy_err      (phy_err),
      .par_ca       (phy_rsp.par_ca),
      .par_wd       (phy_rsp.par_wd),
      .par_rd       (phy_rsp.par_rd),
      .log          (err_log),
      .irq_event    (ecc_irq)
  );

  thb_regs #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb_req       (apb_req),
      .apb_rsp       (apb_rsp),
      .rcfg          (rcfg),
      .init_done     (init_done),
      .dram_rst_n    (dram_rst_n),
      .init_cke      (init_cke),
      .phy_ready     (phy_rsp.ready),
      .init_row      (row_cand[RC_INIT]),
      .init_col      (col_cand[CC_INIT]),
      .init_row_issue(row_issue[RC_INIT]),
      .init_col_issue(col_issue[CC_INIT]),
      .ref_stat      (ref_stat),
      .err_log       (err_log),
      .ecc_irq       (ecc_irq),
      .ref_irq       (ref_irq),
      .irq           (irq)
  );

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_check
    act_held_for_refresh :
    assert property (@(posedge clk) disable iff (!rst_n) act_hold[pc] |-> !row_issue[2*pc]);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
