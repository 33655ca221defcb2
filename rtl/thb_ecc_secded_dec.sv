module thb_ecc_secded_dec
  import thb_ecc_pkg::*;
(
    input  logic [ CW_DATA_WIDTH-1:0] data,
    input  logic [CW_CHECK_WIDTH-1:0] check,
    output logic [ CW_DATA_WIDTH-1:0] data_out,
    output logic                      ce,
    output logic                      ue
);

  logic          [CW_CHECK_WIDTH-1:0] recomputed;
  thb_syndrome_t                      syndrome;
  logic          [ CW_DATA_WIDTH-1:0] data_hit;
  logic                               check_hit;

  thb_ecc_secded_enc u_enc (
      .data (data),
      .check(recomputed)
  );

  assign syndrome = recomputed ^ check;

  // syndrome match
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < CW_DATA_WIDTH; bit_index++) begin
      data_hit[bit_index] = syndrome == H_COLUMNS[bit_index];
    end
    check_hit = 1'b0;
    for (int unsigned bit_index = 0; bit_index < CW_CHECK_WIDTH; bit_index++) begin
      check_hit |= syndrome == thb_syndrome_t'(1 << bit_index);
    end
  end
  assign data_out = data ^ data_hit;
  assign ce       = check_hit || (|data_hit);
  assign ue       = (|syndrome) && !ce;

endmodule
