module thb_fe_beat
  import thb_pkg::*;
(
    input  logic [AXI_ADDR_WIDTH-1:0] addr,
    input  logic [               7:0] len,
    input  logic [               2:0] size,
    input  logic [               1:0] burst,
    output logic [AXI_ADDR_WIDTH-1:0] next_addr,
    output logic [    LINE_BYTES-1:0] lanes
);

  // bursts never cross a 4 KB page, so only the page offset steps
  localparam int unsigned PageBits = 12;
  localparam logic [2:0] MaxSize = 3'(LINE_OFFSET_WIDTH);

  logic [                  2:0] size_used;
  logic [LINE_OFFSET_WIDTH-1:0] size_mask;
  logic [LINE_OFFSET_WIDTH-1:0] first_byte;
  logic [LINE_OFFSET_WIDTH-1:0] last_byte;
  logic [         PageBits-1:0] aligned;
  logic [         PageBits-1:0] stepped;
  logic [         PageBits-1:0] wrap_mask;

  // byte lanes of this beat
  always_comb begin
    size_used = (size > MaxSize) ? MaxSize : size;
    size_mask = LINE_OFFSET_WIDTH'((7'd1 << size_used) - 7'd1);
    first_byte = addr[LINE_OFFSET_WIDTH-1:0];
    last_byte = first_byte | size_mask;
    lanes = ({LINE_BYTES{1'b1}} << first_byte) & ({LINE_BYTES{1'b1}} >> ~last_byte);
  end

  // address of the next beat
  always_comb begin
    aligned   = addr[PageBits-1:0] & ~PageBits'(size_mask);
    stepped   = aligned + (PageBits'(1) << size_used);
    wrap_mask = (PageBits'(len) << size_used) | PageBits'(size_mask);
    next_addr = addr;
    case (burst)
      AXI_BURST_FIXED: next_addr = addr;
      AXI_BURST_WRAP: next_addr[PageBits-1:0] = (aligned & ~wrap_mask) | (stepped & wrap_mask);
      default: next_addr[PageBits-1:0] = stepped;
    endcase
  end

endmodule
