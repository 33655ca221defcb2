module thb_ecc_secded_enc
  import thb_ecc_pkg::*;
(
    input  logic [ CW_DATA_WIDTH-1:0] data,
    output logic [CW_CHECK_WIDTH-1:0] check
);

  always_comb begin
    for (int unsigned row = 0; row < CW_CHECK_WIDTH; row++) begin
      check[row] = ^(data & H_ROWS[row]);
    end
  end

endmodule
