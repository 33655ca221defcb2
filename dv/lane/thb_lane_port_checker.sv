module thb_lane_port_checker
  import thb_lane_pkg::*;
  import thb_lane_env_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 8
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input thb_lane_wsp_t                        wsp,
    input thb_lane_phy_req_t [NUM_CHANNELS-1:0] phy_req,
    input thb_lane_phy_rsp_t [NUM_CHANNELS-1:0] phy_rsp,
    input sheet_t                               sheet,
    input int                                   half,
    input int                                   ack_wdog,
    input int                                   check_wdog,
    input logic                                 reset_command
);

  typedef enum int {
    OP_NONE,
    OP_WIR,
    OP_WDR,
    OP_RESET
  } op_e;

  logic [3:0] controls;
  logic       wrck_fell;
  logic       wrck_rose;
  logic       wrck_last;
  logic       rst_last;

  assign controls  = {wsp.select_wir, wsp.capture_wr, wsp.shift_wr, wsp.update_wr};
  assign wrck_fell = wrck_last && !wsp.wrck;
  assign wrck_rose = !wrck_last && wsp.wrck;

  always @(posedge clk) begin
    wrck_last <= wsp.wrck;
    rst_last  <= rst_n;
  end

  // outputs change only where WRCK falls
  property change_at_fall(logic [4:0] value);
    @(posedge clk) disable iff (!rst_n) $changed(
        value
    ) |-> $fell(
        wsp.wrck
    );
  endproperty

  a_controls_at_fall :
  assert property (change_at_fall({controls, wsp.wsi}))
  else fail("1500: a control or WSI changed away from a falling WRCK");

  a_wrstn_at_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      wsp.wrstn
  ) |-> $fell(
      wsp.wrck
  ) || (wsp.wrstn && !$past(
      rst_n, 2
  )))
  else fail("1500: WRSTN changed away from a falling WRCK");

  // WRSTN falls only for the reset command
  a_wrstn_by_command :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(wsp.wrstn) |-> reset_command)
  else fail("1500: WRSTN pulsed outside the wrapper-reset command");

  // quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (wsp.wrck || wsp.wrstn || controls != 0 || wsp.wsi) fail("1500: port active in reset");
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (phy_req[channel].remap != '0 || phy_req[channel].training_active ||
            phy_req[channel].drive_req || phy_req[channel].sample_req ||
            phy_req[channel].check_req || phy_req[channel].delay_valid ||
            phy_req[channel].drive_en)
          fail($sformatf("phy %0d: request or remap in reset", channel));
      end
    end
  end

  // WRCK phases and op shapes
  int          phase;
  int          idle;
  op_e         op;
  int          op_shifts;
  int          op_cycles;
  bit          op_captured;
  bit          op_updated;
  bit          wir_select;
  bit          expect_quick;
  bit          expect_program;
  logic [31:0] wir_value;
  logic [31:0] wir_in_force;
  int          ops_seen;
  int          wir_ops;
  int          wdr_ops;
  int          reset_ops;
  int          last_wdr_length;
  int          longest_idle_quick;

  function automatic logic [31:0] strip(logic [31:0] value);
    logic [31:0] keep;
    keep = (sheet.wir_length >= 32) ? '1 : ((32'd1 << sheet.wir_length) - 1);
    for (int b = 0; b < int'(sheet.channel_width); b++) keep[int'(sheet.channel_pos)+b] = 1'b0;
    return value & keep;
  endfunction

  function automatic void end_op();
    ops_seen++;
    case (op)
      OP_WIR: begin
        wir_ops++;
        if (op_shifts != int'(sheet.wir_length))
          fail($sformatf(
               "1500: WIR op shifted %0d bits, WIR_CFG.LEN is %0d", op_shifts, sheet.wir_length));
        if (!op_updated) fail("1500: WIR op without update");
        wir_in_force = wir_value;
        expect_quick = strip(wir_value) != strip(sheet.opc_bypass);
      end
      OP_WDR: begin
        wdr_ops++;
        last_wdr_length = op_shifts;
        expect_quick = 0;
        expect_program = op_updated && strip(wir_in_force) == strip(sheet.opc_hard_repair);
      end
      OP_RESET: begin
        reset_ops++;
        if (op_cycles != RESET_CYCLES)
          fail($sformatf("1500: WRSTN low for %0d WRCK cycles", op_cycles));
        expect_quick = 1;
        wir_in_force = sheet.opc_bypass;
      end
      default: ;
    endcase
    op   = OP_NONE;
    idle = 0;
  endfunction

  function automatic void start_op();
    // idle counts the gap and the WRCK cycles after it
    if (expect_quick && idle > 4)
      fail($sformatf("1500: next op after %0d idle WRCK cycles, at most 4", idle));
    if (expect_quick && idle > longest_idle_quick) longest_idle_quick = idle;
    if (expect_program) begin
      if (idle < int'(sheet.program_time))
        fail($sformatf("1500: op %0d WRCK cycles after the fuse program scan", idle));
      if (idle > int'(sheet.program_time) + 4)
        fail($sformatf("1500: read-back %0d WRCK cycles after the program scan", idle));
    end
    expect_quick = 0;
    expect_program = 0;
    op_shifts = 0;
    op_cycles = 0;
    op_captured = 0;
    op_updated = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase = 0;
      idle = 0;
      op = OP_NONE;
      expect_quick = 0;
      expect_program = 0;
      wir_in_force = sheet.opc_bypass;
    end else begin
      // every phase of a running WRCK lasts H cycles
      if (wrck_rose || wrck_fell) begin
        if (wrck_fell && phase + 1 != half)
          fail($sformatf("1500: WRCK high for %0d cycles, H is %0d", phase + 1, half));
        if (wrck_rose && phase + 1 < half)
          fail($sformatf("1500: WRCK low for %0d cycles, H is %0d", phase + 1, half));
        if (wrck_rose && phase + 1 != half && op != OP_NONE)
          fail($sformatf("1500: WRCK paused %0d cycles inside an op", phase + 1));
        phase = 0;
      end else phase++;
      if (!wsp.wrck && op != OP_NONE && phase > half) fail("1500: WRCK stopped inside an op");

      if (wrck_rose) begin
        case (op)
          OP_NONE: begin
            if (!wsp.wrstn) begin
              start_op();
              op = OP_RESET;
              op_cycles = 1;
            end else if (wsp.select_wir) begin
              start_op();
              op = OP_WIR;
              if (!wsp.shift_wr || wsp.capture_wr) fail("1500: WIR op starts without a shift");
              op_shifts = 1;
              wir_value = {wsp.wsi, 31'b0} >> (32 - int'(sheet.wir_length));
            end else if (wsp.capture_wr || wsp.shift_wr) begin
              start_op();
              op = OP_WDR;
              op_captured = wsp.capture_wr;
              if (wsp.capture_wr && wsp.shift_wr) fail("1500: capture and shift in one cycle");
              op_shifts = int'(wsp.shift_wr);
            end else if (wsp.update_wr) fail("1500: update without a shift");
            else idle++;
          end
          OP_WIR: begin
            if (wsp.shift_wr && wsp.select_wir && !wsp.update_wr && op_shifts < 64) begin
              wir_value = (wir_value >> 1) | ({31'b0, wsp.wsi} << (int'(sheet.wir_length) - 1));
              op_shifts++;
            end else if (wsp.update_wr && wsp.select_wir && !wsp.shift_wr && !op_updated)
              op_updated = 1;
            else if (controls == 0 && wsp.wrstn) begin
              if (!op_updated) fail("1500: WIR op ended without update");
              end_op();
              idle = 1;
            end else fail($sformatf("1500: WIR op cycle with controls %b", controls));
          end
          OP_WDR: begin
            if (wsp.select_wir || !wsp.wrstn) fail("1500: WDR op broken by WIR select or reset");
            else if (wsp.shift_wr && !wsp.capture_wr && !wsp.update_wr && !op_updated) op_shifts++;
            else if (wsp.update_wr && !wsp.shift_wr && !wsp.capture_wr && !op_updated)
              op_updated = 1;
            else if (controls == 0) begin
              if (op_shifts == 0) fail("1500: WDR op without a shift");
              end_op();
              idle = 1;
            end else fail($sformatf("1500: WDR op cycle with controls %b", controls));
          end
          OP_RESET: begin
            if (!wsp.wrstn) op_cycles++;
            else if (controls == 0) begin
              end_op();
              idle = 1;
            end else fail("1500: RESET op without its gap");
          end
          default: ;
        endcase
      end
    end
  end

  initial begin
    ops_seen = 0;
    wir_ops = 0;
    wdr_ops = 0;
    reset_ops = 0;
    longest_idle_quick = 0;
    wrck_last = 0;
    rst_last = 0;
  end

  // PHY handshakes, one checker per channel
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_phy
    thb_lane_phy_checker #(
        .CHANNEL(channel)
    ) phy_checker (
        .clk       (clk),
        .rst_n     (rst_n),
        .req       (phy_req[channel]),
        .rsp       (phy_rsp[channel]),
        .ack_wdog  (ack_wdog),
        .check_wdog(check_wdog)
    );
  end

endmodule
