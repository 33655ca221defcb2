package thb_ecc_pkg;

  localparam int unsigned CW_DATA_WIDTH = 64;
  localparam int unsigned CW_CHECK_WIDTH = 8;

  typedef logic [CW_CHECK_WIDTH-1:0] thb_syndrome_t;
  typedef thb_syndrome_t [CW_DATA_WIDTH-1:0] thb_columns_t;
  typedef logic [CW_CHECK_WIDTH-1:0][CW_DATA_WIDTH-1:0] thb_rows_t;

  // Hsiao code with the 56 weight-3 columns in ascending order and then the
  // eight rotations of 8'h1f, so every check bit covers 26 data bits
  function automatic thb_columns_t hsiao_columns();
    thb_columns_t columns;
    int unsigned  next;
    next = 0;
    for (int unsigned value = 0; value < 256; value++) begin
      if ($countones(value[CW_CHECK_WIDTH-1:0]) == 3) begin
        columns[next] = value[CW_CHECK_WIDTH-1:0];
        next++;
      end
    end
    for (int unsigned rotation = 0; rotation < CW_CHECK_WIDTH; rotation++) begin
      columns[next] = thb_syndrome_t'((16'h001f << rotation) | (16'h001f >> (CW_CHECK_WIDTH - rotation)));
      next++;
    end
    return columns;
  endfunction

  function automatic thb_rows_t hsiao_rows(thb_columns_t columns);
    thb_rows_t rows;
    for (int unsigned row = 0; row < CW_CHECK_WIDTH; row++) begin
      for (int unsigned bit_index = 0; bit_index < CW_DATA_WIDTH; bit_index++) begin
        rows[row][bit_index] = columns[bit_index][row];
      end
    end
    return rows;
  endfunction

  localparam thb_columns_t H_COLUMNS = hsiao_columns();
  localparam thb_rows_t H_ROWS = hsiao_rows(H_COLUMNS);

  // poisoned check bits differ from the true ones by a weight-7 pattern. No
  // column has weight 7, so the word decodes as uncorrectable even with one
  // further bit flipped
  localparam thb_syndrome_t POISON = 8'h7f;

endpackage
