module thb_axi_fe
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT,
    parameter type axi_req_t = thb_axi_req_t,
    parameter type axi_rsp_t = thb_axi_rsp_t
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  axi_req_t                            axi_req,
    output axi_rsp_t                            axi_rsp,
    // verilator lint_off UNUSEDSIGNAL
    // only the address map is read here
    input  thb_rcfg_t                           rcfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                init_done,
    input  logic                                shutdown,
    output thb_rd_req_t                         rd_req,
    output logic          [         NUM_PC-1:0] rd_req_valid,
    input  logic          [         NUM_PC-1:0] rd_req_ready,
    output thb_wr_req_t                         wr_req,
    output logic          [         NUM_PC-1:0] wr_req_valid,
    input  logic          [         NUM_PC-1:0] wr_req_ready,
    input  thb_fwd_t      [         NUM_PC-1:0] fwd,
    output logic          [         NUM_PC-1:0] fwd_ready,
    output logic          [WDB_COUNT_WIDTH-1:0] wdb_count,
    input  logic                                wdb_rd_valid,
    input  logic          [  WDB_IDX_WIDTH-1:0] wdb_rd_slot,
    output logic                                wdb_rd_ready,
    output logic                                wdb_rd_data_valid,
    output thb_wdb_line_t                       wdb_rd_data,
    input  logic                                wdb_release_valid,
    input  logic          [  WDB_IDX_WIDTH-1:0] wdb_release_slot,
    input  thb_rd_line_t  [         NUM_PC-1:0] rd_line,
    output logic                                idle
);

  localparam int unsigned IdWidth = CFG.AXI_ID_WIDTH;

  logic                              live_early;
  logic                              live;
  logic                              refuse;

  // read path to ROB
  logic                              rob_ok;
  logic          [ROB_IDX_WIDTH-1:0] rob_slot;
  logic                              rob_alloc;
  logic          [      IdWidth-1:0] rob_id;
  logic                              rob_last;
  logic                              rob_local;
  logic          [              1:0] rob_resp;
  logic                              rd_empty;

  // R and B
  logic                              ar_ready;
  logic                              r_valid;
  logic          [      IdWidth-1:0] r_id;
  logic          [   LINE_WIDTH-1:0] r_data;
  logic          [              1:0] r_resp;
  logic                              r_last;
  logic                              rob_empty;
  logic                              aw_ready;
  logic                              w_ready;
  logic                              b_valid;
  logic          [      IdWidth-1:0] b_id;
  logic          [              1:0] b_resp;
  logic                              wr_empty;

  // WDB
  logic                              wdb_ok;
  logic          [WDB_IDX_WIDTH-1:0] wdb_slot;
  logic                              wdb_alloc;
  thb_wdb_line_t                     wdb_line;
  logic                              copy_valid;
  logic          [WDB_IDX_WIDTH-1:0] copy_slot;
  logic                              copy_grant;
  logic                              copy_data_valid;
  logic          [    WDB_DEPTH-1:0] copy_pending;
  logic                              wdb_empty;

  // Outputs stay quiet for one cycle after reset ends, so live is two flops behind rst_n.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_early <= 1'b0;
      live       <= 1'b0;
    end else begin
      live_early <= 1'b1;
      live       <= live_early;
    end
  end

  assign refuse = !init_done || shutdown;

  thb_fe_rd #(
      .CFG     (CFG),
      .ID_WIDTH(IdWidth)
  ) u_rd (
      .clk         (clk),
      .rst_n       (rst_n),
      .live        (live),
      .map         (rcfg.map),
      .refuse      (refuse),
      .ar_valid    (axi_req.ar_valid),
      .ar_ready    (ar_ready),
      .ar_id       (axi_req.ar.id),
      .ar_addr     (axi_req.ar.addr),
      .ar_len      (axi_req.ar.len),
      .ar_size     (axi_req.ar.size),
      .ar_burst    (axi_req.ar.burst),
      .rob_ok      (rob_ok),
      .rob_slot    (rob_slot),
      .rob_alloc   (rob_alloc),
      .rob_id      (rob_id),
      .rob_last    (rob_last),
      .rob_local   (rob_local),
      .rob_resp    (rob_resp),
      .rd_req      (rd_req),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .empty       (rd_empty)
  );

  thb_fe_rob #(
      .ID_WIDTH(IdWidth)
  ) u_rob (
      .clk            (clk),
      .rst_n          (rst_n),
      .live           (live),
      .alloc_ok       (rob_ok),
      .alloc_slot     (rob_slot),
      .alloc_valid    (rob_alloc),
      .alloc_id       (rob_id),
      .alloc_last     (rob_last),
      .alloc_local    (rob_local),
      .alloc_resp     (rob_resp),
      .rd_line        (rd_line),
      .fwd            (fwd),
      .fwd_ready      (fwd_ready),
      .copy_valid     (copy_valid),
      .copy_slot      (copy_slot),
      .copy_grant     (copy_grant),
      .copy_data_valid(copy_data_valid),
      .copy_data      (wdb_rd_data.data),
      .copy_pending   (copy_pending),
      .r_valid        (r_valid),
      .r_ready        (axi_req.r_ready),
      .r_id           (r_id),
      .r_data         (r_data),
      .r_resp         (r_resp),
      .r_last         (r_last),
      .empty          (rob_empty)
  );

  thb_fe_wr #(
      .CFG     (CFG),
      .ID_WIDTH(IdWidth)
  ) u_wr (
      .clk         (clk),
      .rst_n       (rst_n),
      .live        (live),
      .map         (rcfg.map),
      .refuse      (refuse),
      .aw_valid    (axi_req.aw_valid),
      .aw_ready    (aw_ready),
      .aw_id       (axi_req.aw.id),
      .aw_addr     (axi_req.aw.addr),
      .aw_len      (axi_req.aw.len),
      .aw_size     (axi_req.aw.size),
      .aw_burst    (axi_req.aw.burst),
      .w_valid     (axi_req.w_valid),
      .w_ready     (w_ready),
      .w_data      (axi_req.w.data),
      .w_strb      (axi_req.w.strb),
      .w_last      (axi_req.w.last),
      .b_valid     (b_valid),
      .b_ready     (axi_req.b_ready),
      .b_id        (b_id),
      .b_resp      (b_resp),
      .wdb_ok      (wdb_ok),
      .wdb_slot    (wdb_slot),
      .wdb_alloc   (wdb_alloc),
      .wdb_line    (wdb_line),
      .wr_req      (wr_req),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .empty       (wr_empty)
  );

  thb_fe_wdb u_wdb (
      .clk            (clk),
      .rst_n          (rst_n),
      .live           (live),
      .alloc_ok       (wdb_ok),
      .alloc_slot     (wdb_slot),
      .alloc_valid    (wdb_alloc),
      .alloc_line     (wdb_line),
      .release_valid  (wdb_release_valid),
      .release_slot   (wdb_release_slot),
      .copy_pending   (copy_pending),
      .rd_valid       (wdb_rd_valid),
      .rd_slot        (wdb_rd_slot),
      .rd_ready       (wdb_rd_ready),
      .rd_data_valid  (wdb_rd_data_valid),
      .copy_valid     (copy_valid),
      .copy_slot      (copy_slot),
      .copy_grant     (copy_grant),
      .copy_data_valid(copy_data_valid),
      .rd_data        (wdb_rd_data),
      .count          (wdb_count),
      .empty          (wdb_empty)
  );

  // AXI responses
  always_comb begin
    axi_rsp          = '0;
    axi_rsp.ar_ready = ar_ready;
    axi_rsp.r_valid  = r_valid;
    axi_rsp.r.id     = r_id;
    axi_rsp.r.data   = r_data;
    axi_rsp.r.resp   = r_resp;
    axi_rsp.r.last   = r_last;
    axi_rsp.aw_ready = aw_ready;
    axi_rsp.w_ready  = w_ready;
    axi_rsp.b_valid  = b_valid;
    axi_rsp.b.id     = b_id;
    axi_rsp.b.resp   = b_resp;
  end

  assign idle = rd_empty && rob_empty && wr_empty && wdb_empty;

  // The assertions sample rst_n on the clock, while the flops use it asynchronously.
  // verilator lint_off SYNCASYNCNET
  // verilog_format: off
  quiet_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    !live |-> !(ar_ready || aw_ready || w_ready || r_valid || b_valid || wdb_rd_ready
              || rd_req_valid != '0 || wr_req_valid != '0 || fwd_ready != '0));

  one_line_request_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(rd_req_valid) && $onehot0(wr_req_valid));

  r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_rsp.r_valid && !axi_req.r_ready |=> axi_rsp.r_valid && $stable(axi_rsp.r));

  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_rsp.b_valid && !axi_req.b_ready |=> axi_rsp.b_valid && $stable(axi_rsp.b));

  rd_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_req_valid & ~rd_req_ready) != '0 |=> rd_req_valid != '0 && $stable(rd_req));

  wr_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_req_valid & ~wr_req_ready) != '0 |=> wr_req_valid != '0 && $stable(wr_req));
  // verilog_format: on
  // verilator lint_on SYNCASYNCNET

endmodule
