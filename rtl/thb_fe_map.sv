module thb_fe_map
  import thb_pkg::*;
#(
    parameter thb_cfg_t CFG = THB_CFG_DEFAULT
) (
    input  thb_map_t                       map,
    input  logic     [LINE_ADDR_WIDTH-1:0] line_addr,
    output logic                           pc,
    output logic     [ MAX_BANK_WIDTH-1:0] bank,
    output logic     [  MAX_ROW_WIDTH-1:0] row,
    output logic     [ LINE_COL_WIDTH-1:0] col
);

  localparam int unsigned BankWidth = $clog2(CFG.NUM_BANKS);
  localparam int unsigned RowWidth = CFG.ROW_WIDTH;
  localparam int unsigned SelectWidth = 32;

  logic [SelectWidth-1:0] addr_wide;
  logic [   RowWidth-1:0] row_shifted;
  logic [  BankWidth-1:0] hash_bits;
  logic [  BankWidth-1:0] plain_bank;

  // bit selects
  always_comb begin
    addr_wide = SelectWidth'(line_addr);
    pc = addr_wide[map.pc_bit];
    for (int i = 0; i < LINE_COL_WIDTH; i++) begin
      col[i] = addr_wide[map.col_bit[i]];
    end
    for (int i = 0; i < BankWidth; i++) begin
      plain_bank[i] = addr_wide[map.bank_bit[i]];
    end
    row_shifted = RowWidth'(addr_wide >> map.row_base);
    row = MAX_ROW_WIDTH'(row_shifted);
  end

  // bank hash
  always_comb begin
    hash_bits = BankWidth'(row >> map.hash_base);
    bank = '0;
    bank[BankWidth-1:0] = map.hash_en ? plain_bank ^ hash_bits : plain_bank;
  end

endmodule
