module thb_lane_wrapper_model
  import thb_lane_pkg::*;
  import thb_lane_env_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 8
) (
    input  logic                             clk,
    input  thb_lane_wsp_t                    wsp,
    output logic                             wso,
    input  sheet_t                           sheet,
    input  int                               wso_delay,
    input  lanes_t        [NUM_CHANNELS-1:0] to_driven,
    output lanes_t        [NUM_CHANNELS-1:0] from_driven,
    output codes_t        [NUM_CHANNELS-1:0] codes,
    output logic          [NUM_CHANNELS-1:0] read_ready,
    input  logic          [NUM_CHANNELS-1:0] write_strobe,
    input  lanes_t        [NUM_CHANNELS-1:0] write_pass
);

  typedef enum int {
    INST_BYPASS,
    INST_BND_CAPTURE,
    INST_BND_DRIVE,
    INST_SOFT_REPAIR,
    INST_HARD_REPAIR,
    INST_READ_PATTERN,
    INST_STICKY
  } inst_e;

  localparam int SHIFT_BITS = 2048;

  logic   [          31:0] wir;
  logic   [SHIFT_BITS-1:0] data;
  inst_e                   inst;
  int                      inst_channel;
  int                      shifts;
  bit                      in_scan;

  codes_t                  soft_codes      [NUM_CHANNELS];
  codes_t                  hard_codes      [NUM_CHANNELS];
  lanes_t                  boundary_out    [NUM_CHANNELS];
  logic   [SHIFT_BITS-1:0] seed            [NUM_CHANNELS];
  lanes_t                  sticky          [NUM_CHANNELS];

  // fuse programming
  int                      program_left;
  int                      program_channel;
  codes_t                  program_codes;
  int                      program_errors;
  int                      programs_done;

  // seen by the tests
  int                      wir_loads;
  bit                      dirty;
  int                      resets_seen;
  logic   [          31:0] last_wir;

  function automatic logic [31:0] field_mask();
    logic [31:0] mask;
    mask = '0;
    for (int b = 0; b < int'(sheet.channel_width); b++) mask[int'(sheet.channel_pos)+b] = 1'b1;
    return mask;
  endfunction

  function automatic logic [31:0] wir_mask();
    return (sheet.wir_length >= 32) ? '1 : ((32'd1 << sheet.wir_length) - 1);
  endfunction

  function automatic bit opcode_is(logic [31:0] value, logic [31:0] opcode);
    logic [31:0] keep;
    keep = wir_mask() & ~field_mask();
    return (value & keep) == (opcode & keep);
  endfunction

  function automatic int selected_length();
    case (inst)
      INST_BND_CAPTURE, INST_BND_DRIVE: return int'(sheet.len_bnd);
      INST_SOFT_REPAIR, INST_HARD_REPAIR: return int'(sheet.len_repair);
      INST_READ_PATTERN: return int'(sheet.len_seed);
      INST_STICKY: return int'(sheet.len_sticky);
      default: return 1;
    endcase
  endfunction

  function automatic codes_t in_force(int channel);
    codes_t result;
    for (int group = 0; group < MAX_GROUPS; group++) begin
      result[group] = (soft_codes[channel][group] != 0) ? soft_codes[channel][group] : hard_codes[channel][group];
    end
    return result;
  endfunction

  function automatic logic [SHIFT_BITS-1:0] codes_image(codes_t value);
    logic [SHIFT_BITS-1:0] image;
    image = '0;
    for (int group = 0; group < num_groups(); group++) begin
      for (int b = 0; b < CODE_WIDTH; b++)
      image[int'(map.groups[group].offset)+b] = value[group][b];
    end
    return image;
  endfunction

  function automatic codes_t image_codes(logic [SHIFT_BITS-1:0] image);
    codes_t value;
    value = '0;
    for (int group = 0; group < num_groups(); group++) begin
      for (int b = 0; b < CODE_WIDTH; b++)
      value[group][b] = image[int'(map.groups[group].offset)+b];
    end
    return value;
  endfunction

  function automatic logic [SHIFT_BITS-1:0] capture_boundary(int channel);
    logic [SHIFT_BITS-1:0] image;
    codes_t device_codes;
    int pin;
    image = '0;
    device_codes = in_force(channel);
    for (int lane = 0; lane < num_lanes(); lane++) begin
      if (!goes_to_device(lane)) continue;
      pin = wire_of(device_codes, lane);
      if (pin < 0) continue;
      image[int'(map.lanes[lane].bnd_to)] = receive(channel, pin, to_driven[channel]);
    end
    return image;
  endfunction

  function automatic logic [SHIFT_BITS-1:0] capture_value();
    logic [SHIFT_BITS-1:0] image;
    image = '0;
    case (inst)
      INST_BND_CAPTURE, INST_BND_DRIVE: image = capture_boundary(inst_channel);
      INST_SOFT_REPAIR: image = codes_image(soft_codes[inst_channel]);
      INST_HARD_REPAIR: image = codes_image(hard_codes[inst_channel]);
      INST_READ_PATTERN: image = seed[inst_channel];
      INST_STICKY: image[MAX_LANES-1:0] = sticky[inst_channel];
      default: ;
    endcase
    return image;
  endfunction

  function automatic void decode();
    logic [31:0] value;
    value = wir & wir_mask();
    inst_channel = int'((value & field_mask()) >> sheet.channel_pos);
    last_wir = value;
    wir_loads++;
    if (opcode_is(value, sheet.opc_bypass)) inst = INST_BYPASS;
    else if (opcode_is(value, sheet.opc_bnd_capture)) inst = INST_BND_CAPTURE;
    else if (opcode_is(value, sheet.opc_bnd_drive)) inst = INST_BND_DRIVE;
    else if (opcode_is(value, sheet.opc_soft_repair)) inst = INST_SOFT_REPAIR;
    else if (opcode_is(value, sheet.opc_hard_repair)) inst = INST_HARD_REPAIR;
    else if (opcode_is(value, sheet.opc_read_pattern)) inst = INST_READ_PATTERN;
    else if (opcode_is(value, sheet.opc_sticky)) inst = INST_STICKY;
    else begin
      inst = INST_BYPASS;
      fail($sformatf("wrapper: WIR loaded with unknown opcode 0x%0h", value));
    end
    if (inst != INST_BYPASS && inst_channel >= NUM_CHANNELS) begin
      fail($sformatf("wrapper: WIR selects channel %0d", inst_channel));
      inst = INST_BYPASS;
    end
  endfunction

  function automatic void update();
    case (inst)
      INST_BND_DRIVE: boundary_out[inst_channel] = data[MAX_LANES-1:0];
      INST_SOFT_REPAIR: soft_codes[inst_channel] = image_codes(data);
      INST_HARD_REPAIR: begin
        program_left = int'(sheet.program_time);
        program_channel = inst_channel;
        program_codes = image_codes(data);
      end
      INST_READ_PATTERN: begin
        seed[inst_channel] = '0;
        for (int b = 0; b < int'(sheet.len_seed); b++) seed[inst_channel][b] = data[b];
      end
      INST_STICKY: sticky[inst_channel] = data[MAX_LANES-1:0];
      default: ;
    endcase
  endfunction

  function automatic void commit_program();
    for (int group = 0; group < MAX_GROUPS; group++) begin
      if (program_codes[group] != 0) hard_codes[program_channel][group] = program_codes[group];
    end
    programs_done++;
  endfunction

  // power-up state: no fuses blown unless a test sets them
  initial begin
    inst = INST_BYPASS;
    inst_channel = 0;
    wir = '0;
    data = '0;
    program_left = 0;
    program_errors = 0;
    programs_done = 0;
    wir_loads = 0;
    resets_seen = 0;
    dirty = 1'b1;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      soft_codes[channel] = '0;
      hard_codes[channel] = '0;
      boundary_out[channel] = '0;
      seed[channel] = '0;
      sticky[channel] = '0;
    end
  end

  // WRSTN: every WIR to bypass, soft codes cleared, hard codes kept
  always @(negedge wsp.wrstn) begin
    resets_seen++;
    dirty = 1'b1;
    inst = INST_BYPASS;
    shifts = 0;
    in_scan = 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) soft_codes[channel] = '0;
    if (program_left > 0) begin
      program_errors++;
      $display("wrapper: WRSTN low in the fuse program time of channel %0d", program_channel);
      commit_program();
      program_left = 0;
    end
  end

  always @(posedge wsp.wrck) begin
    dirty = 1'b1;
    if (wsp.wrstn) begin
      if (program_left > 0) begin
        if (wsp.select_wir || wsp.capture_wr || wsp.shift_wr || wsp.update_wr) begin
          program_errors++;
          $display("wrapper: scan inside the fuse program time of channel %0d", program_channel);
        end
        program_left--;
        if (program_left == 0) commit_program();
      end

      if (wsp.select_wir) begin
        if (wsp.shift_wr) begin
          wir = wir >> 1;
          wir[int'(sheet.wir_length)-1] = wsp.wsi;
          shifts++;
          in_scan = 1'b1;
        end
        if (wsp.update_wr) begin
          if (shifts != int'(sheet.wir_length))
            fail($sformatf("wrapper: WIR op shifted %0d bits, WIR is %0d", shifts, sheet.wir_length
                 ));
          decode();
          shifts  = 0;
          in_scan = 1'b0;
        end
      end else begin
        if (wsp.capture_wr) begin
          data = capture_value();
          shifts = 0;
          in_scan = 1'b1;
        end
        if (wsp.shift_wr) begin
          data = data >> 1;
          data[selected_length()-1] = wsp.wsi;
          shifts++;
          in_scan = 1'b1;
        end
        if (wsp.update_wr) begin
          if (shifts != selected_length())
            fail($sformatf(
                 "wrapper: WDR op (instruction %s) shifted %0d bits, register is %0d",
                 inst.name(),
                 shifts,
                 selected_length()
                 ));
          update();
          shifts  = 0;
          in_scan = 1'b0;
        end
        if (!wsp.capture_wr && !wsp.shift_wr && !wsp.update_wr && in_scan) begin
          if (shifts != selected_length())
            fail($sformatf(
                 "wrapper: WDR op (instruction %s) shifted %0d bits, register is %0d",
                 inst.name(),
                 shifts,
                 selected_length()
                 ));
          shifts  = 0;
          in_scan = 1'b0;
        end
      end
    end
  end

  // WSO is unsettled for wso_delay cycles after the falling edge
  always @(negedge wsp.wrck) begin
    logic value;
    value = wsp.select_wir ? wir[0] : data[0];
    wso <= 1'bx;
    if (wso_delay == 0) wso <= value;
    else begin
      repeat (wso_delay) @(posedge clk);
      wso <= value;
    end
  end

  initial wso = 1'b0;

  // write check: the device compares what arrives on each lane
  always @(posedge clk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (write_strobe[channel]) begin
        for (int lane = 0; lane < num_lanes(); lane++) begin
          if (!map.lanes[lane].sticky_valid) continue;
          if (inst != INST_STICKY || inst_channel != channel || !write_pass[channel][lane] ||
              spare_in_force(
                  in_force(channel), lane
              ))
            sticky[channel][int'(map.lanes[lane].sticky)] = 1'b1;
        end
      end
    end
  end

  // one cycle late, which no test can see; recomputed only after a WRCK edge or reset
  always @(posedge clk) begin
    #1;
    if (dirty) begin
      dirty = 1'b0;
      outputs();
    end
  end

  function automatic void outputs();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      codes[channel] = in_force(channel);
      read_ready[channel] = inst == INST_READ_PATTERN && inst_channel == channel &&
          seed[channel] == SHIFT_BITS'(sheet.read_seed);
      from_driven[channel] = '0;
      if (inst == INST_BND_DRIVE && inst_channel == channel) begin
        for (int lane = 0; lane < num_lanes(); lane++) begin
          int pin;
          if (!comes_from_device(lane)) continue;
          pin = wire_of(codes[channel], lane);
          if (pin >= 0) from_driven[channel][pin] = boundary_out[channel][map.lanes[lane].bnd_from];
        end
      end
    end
  endfunction

endmodule
