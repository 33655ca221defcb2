module thb_lane_scan_buffer
  import thb_lane_pkg::*;
#(
    parameter thb_lane_cfg_t CFG = THB_LANE_CFG_DEFAULT
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 start,
    input  logic [      WDR_LEN_WIDTH-1:0]                       length,
    input  logic                                                 shift,
    input  logic                                                 shift_in,
    output logic                                                 first,
    input  logic [            LOADERS-1:0]                       load,
    input  logic [            LOADERS-1:0][CFG.MAX_WDR_BITS-1:0] load_data,
    output logic [   CFG.MAX_WDR_BITS-1:0]                       data,
    input  logic                                                 window_write,
    input  logic [ WINDOW_INDEX_WIDTH-1:0]                       window_index,
    input  logic [LANE_APB_DATA_WIDTH-1:0]                       window_wdata,
    output logic [LANE_APB_DATA_WIDTH-1:0]                       window_rdata
);

  localparam int unsigned BITS = CFG.MAX_WDR_BITS;
  localparam int unsigned WORDS = (BITS + LANE_APB_DATA_WIDTH - 1) / LANE_APB_DATA_WIDTH;
  localparam int unsigned PADDED = WORDS * LANE_APB_DATA_WIDTH;

  logic [  BITS-1:0] buffer;
  logic [  BITS-1:0] top;
  logic [  BITS-1:0] loaded;
  logic [PADDED-1:0] padded;

  // The insert point of a shift is a one-hot mask decoded when the op starts, so the shift itself
  // compares nothing with the length.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top <= '0;
    end else if (start) begin
      for (int index = 0; index < BITS; index++) begin
        top[index] <= length == WDR_LEN_WIDTH'(index + 1);
      end
    end
  end

  always_comb begin
    loaded = '0;
    for (int loader = 0; loader < LOADERS; loader++) begin
      if (load[loader]) begin
        loaded = load_data[loader];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer <= '0;
    end else if (shift) begin
      for (int index = 0; index < BITS - 1; index++) begin
        buffer[index] <= top[index] ? shift_in : buffer[index+1];
      end
      buffer[BITS-1] <= shift_in;
    end else if (|load) begin
      buffer <= loaded;
    end else if (window_write) begin
      for (int word = 0; word < WORDS; word++) begin
        if (window_index == WINDOW_INDEX_WIDTH'(word)) begin
          for (int index = 0; index < LANE_APB_DATA_WIDTH; index++) begin
            if (word * LANE_APB_DATA_WIDTH + index < BITS) begin
              buffer[word*LANE_APB_DATA_WIDTH+index] <= window_wdata[index];
            end
          end
        end
      end
    end
  end

  assign first  = buffer[0];
  assign data   = buffer;

  // software window
  assign padded = PADDED'(buffer);
  always_comb begin
    window_rdata = '0;
    for (int word = 0; word < WORDS; word++) begin
      if (window_index == WINDOW_INDEX_WIDTH'(word)) begin
        window_rdata = padded[word*LANE_APB_DATA_WIDTH+:LANE_APB_DATA_WIDTH];
      end
    end
  end

  one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({shift, |load, window_write}));

  one_loader :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(load));

  length_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> length != '0 && length <= WDR_LEN_WIDTH'(BITS));

endmodule
