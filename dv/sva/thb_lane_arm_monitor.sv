module thb_lane_arm_monitor
  import thb_lane_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input thb_lane_apb_req_t  apb_req,
    input thb_lane_apb_rsp_t  apb_rsp,
    input thb_lane_rcfg_t     rcfg,
    input thb_lane_cmd_t      cmd,
    input logic               command_done,
    input thb_lane_scan_req_t scan_req,
    input thb_lane_scan_rsp_t scan_rsp
);

  localparam logic [LANE_APB_ADDR_WIDTH-1:0] ADDR_CMD = 12'h008;
  localparam logic [LANE_APB_ADDR_WIDTH-1:0] ADDR_ARM = 12'h018;

  // APB writes as the port shows them
  logic write_done;
  logic key_last;
  logic command_armed;

  assign write_done = apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_last <= 1'b0;
      command_armed <= 1'b0;
    end else if (write_done) begin
      key_last <= apb_req.paddr == ADDR_ARM && apb_req.pwdata == LANE_ARM_KEY;
      if (apb_req.paddr == ADDR_CMD) begin
        command_armed <= key_last;
      end
    end
  end

  // opcodes as the WIR receives them, channel field replaced and cut to the WIR length
  function automatic logic [WIR_MAX_BITS-1:0] on_wire(input logic [WIR_MAX_BITS-1:0] opcode);
    logic [WIR_MAX_BITS-1:0] channel_field;
    logic [WIR_MAX_BITS-1:0] length_mask;
    channel_field = ((WIR_MAX_BITS'(1) << rcfg.wir_channel_width) - WIR_MAX_BITS'(1))
        << rcfg.wir_channel_pos;
    length_mask = (rcfg.wir_length >= WIR_LEN_WIDTH'(WIR_MAX_BITS)) ? '1
        : (WIR_MAX_BITS'(1) << rcfg.wir_length) - WIR_MAX_BITS'(1);
    return opcode & ~channel_field & length_mask;
  endfunction

  logic [WIR_MAX_BITS-1:0] hard_opcode;
  logic                    opcodes_distinct;

  assign hard_opcode = on_wire(rcfg.opc_hard_repair);
  assign opcodes_distinct = on_wire(
      rcfg.opc_bypass
  ) != hard_opcode && on_wire(
      rcfg.opc_bnd_capture
  ) != hard_opcode && on_wire(
      rcfg.opc_bnd_drive
  ) != hard_opcode && on_wire(
      rcfg.opc_soft_repair
  ) != hard_opcode && on_wire(
      rcfg.opc_read_pattern
  ) != hard_opcode && on_wire(
      rcfg.opc_sticky
  ) != hard_opcode;

  // command in work and the instruction in the WIR
  logic          accepted;
  logic          hard_wir_request;
  logic          hard_in_wir;
  thb_lane_cmd_e command;
  logic          hard_read_allowed;
  logic          armed_repair;

  assign accepted = scan_req.valid && scan_rsp.ready;
  assign hard_wir_request = accepted && scan_req.kind == SCAN_WIR && on_wire(
      scan_req.opcode
  ) == hard_opcode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hard_in_wir <= 1'b0;
      command <= CMD_NONE;
      hard_read_allowed <= 1'b0;
      armed_repair <= 1'b0;
    end else begin
      if (accepted && (scan_req.kind == SCAN_WIR || scan_req.kind == SCAN_RESET)) begin
        hard_in_wir <= hard_wir_request;
      end
      if (cmd.valid && cmd.cmd != CMD_ABORT) begin
        command <= cmd.cmd;
        hard_read_allowed <= cmd.cmd == CMD_FLOW
            || cmd.cmd == CMD_STEP && cmd.step == STEP_HARD_READ;
        armed_repair <= cmd.cmd == CMD_HARD_REPAIR && command_armed;
      end else if (command_done) begin
        command <= CMD_NONE;
        hard_read_allowed <= 1'b0;
        armed_repair <= 1'b0;
      end
    end
  end

  // A raw scan may load any opcode, so it is outside the rule.
  logic unarmed_command;
  logic unarmed_wir;
  logic unarmed_program;

  assign unarmed_command = cmd.valid && cmd.cmd == CMD_HARD_REPAIR && !command_armed;
  assign unarmed_wir = opcodes_distinct && hard_wir_request && command != CMD_RAW
      && !armed_repair && !hard_read_allowed;
  assign unarmed_program = opcodes_distinct && accepted && scan_req.kind == SCAN_WDR
      && scan_req.update && hard_in_wir && command != CMD_RAW && !armed_repair;

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      arm_command : assert (!unarmed_command);
      arm_hard_wir : assert (!unarmed_wir);
      arm_program : assert (!unarmed_program);
    end
  end
`else
  arm_command :
  assert property (@(posedge clk) disable iff (!rst_n) !unarmed_command);

  arm_hard_wir :
  assert property (@(posedge clk) disable iff (!rst_n) !unarmed_wir);

  arm_program :
  assert property (@(posedge clk) disable iff (!rst_n) !unarmed_program);
`endif

endmodule
