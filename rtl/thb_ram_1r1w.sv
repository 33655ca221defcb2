module thb_ram_1r1w #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_LIMIT_BITS;

  // macro by depth, tiled across width and depth
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_SEL_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned ROW_SLOTS = 1 << ROW_SEL_WIDTH;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end

  end else begin : g_macro

    logic [MACRO_ADDR_WIDTH-1:0] macro_waddr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_raddr;
    logic [ROW_SEL_WIDTH-1:0] wrow;
    logic [ROW_SEL_WIDTH-1:0] rrow;
    logic [ROW_SEL_WIDTH-1:0] rrow_q;
    logic [PADDED_WIDTH-1:0] padded_wdata;
    logic [ROW_SLOTS-1:0][PADDED_WIDTH-1:0] row_rdata;
    logic read_taken;
    logic [WIDTH-1:0] held;
    logic [WIDTH-1:0] macro_rdata;

    // address split into macro row and word
    assign macro_waddr = MACRO_ADDR_WIDTH'(waddr);
    assign macro_raddr = MACRO_ADDR_WIDTH'(raddr);

    if (ROWS > 1) begin : g_rows
      assign wrow = ROW_SEL_WIDTH'(waddr >> MACRO_ADDR_WIDTH);
      assign rrow = ROW_SEL_WIDTH'(raddr >> MACRO_ADDR_WIDTH);
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    assign padded_wdata = PADDED_WIDTH'(wdata);

    // tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we && (wrow == ROW_SEL_WIDTH'(row));
      assign row_re = re && (rrow == ROW_SEL_WIDTH'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rdata_out(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .raddr_in (macro_raddr),
              .ren_in   (row_re),
              .wdata_in (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .waddr_in (macro_waddr),
              .wen_in   (row_we),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .wclk     (clk)
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rdata_out(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .raddr_in (macro_raddr),
              .ren_in   (row_re),
              .wdata_in (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .waddr_in (macro_waddr),
              .wen_in   (row_we),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .wclk     (clk)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rdata_out(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .raddr_in (macro_raddr),
              .ren_in   (row_re),
              .wdata_in (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .waddr_in (macro_waddr),
              .wen_in   (row_we),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .wclk     (clk)
          );
        end
      end
    end

    for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_unused_row
      assign row_rdata[row] = '0;
    end

    // The macro output is defined only in the cycle after a read, so a copy is kept to hold rdata
    // until the next read.
    always_ff @(posedge clk) begin
      read_taken <= re;
      if (re) begin
        rrow_q <= rrow;
      end
      if (read_taken) begin
        held <= macro_rdata;
      end
    end

    assign macro_rdata = WIDTH'(row_rdata[rrow_q]);
    assign rdata = read_taken ? macro_rdata : held;

  end

  same_address_read_write :
  assert property (@(posedge clk) !(we === 1'b1 && re === 1'b1 && waddr == raddr))
  else $error("read and write of address %0d in one cycle", raddr);

endmodule
