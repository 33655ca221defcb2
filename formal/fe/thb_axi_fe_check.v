module thb_axi_fe_check (
    input clk
);

  wire [15:0] assumes;
  wire [ 8:0] asserts;
  wire [ 7:0] covers;
  wire [15:0] invariants;

`ifdef FAIR
  localparam FAIR_RUN = 1'b1;
`else
  localparam FAIR_RUN = 1'b0;
`endif

  // harness inputs left open are driven freely every cycle
  thb_axi_fe_formal u_harness (
      .clk       (clk),
      .fair      (FAIR_RUN),
      .assumes   (assumes),
      .asserts   (asserts),
      .covers    (covers),
      .invariants(invariants)
  );

  always @(*) assume (&assumes);

  genvar i;
  generate
    for (i = 0; i < 9; i = i + 1) begin : g_check
      always @(*) assert (asserts[i]);
    end
    for (i = 0; i < 8; i = i + 1) begin : g_cover
      always @(*) cover (covers[i]);
    end
`ifdef INVARIANTS
    for (i = 0; i < 16; i = i + 1) begin : g_invariant
      always @(*) assert (invariants[i]);
    end
`endif
  endgenerate

endmodule
