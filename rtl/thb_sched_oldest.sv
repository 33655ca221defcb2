module thb_sched_oldest #(
    parameter int unsigned DEPTH = 32
) (
    input  logic [DEPTH-1:0]            request,
    input  logic [DEPTH-1:0][DEPTH-1:0] older,
    input  logic [DEPTH-1:0]            outside,
    output logic [DEPTH-1:0]            grant,
    output logic                        any
);

  // an entry wins when no requesting entry is older than it, here or in the other queue
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      logic beaten;
      beaten = outside[i];
      for (int j = 0; j < DEPTH; j++) begin
        if (j != i) beaten = beaten | (request[j] & older[j][i]);
      end
      grant[i] = request[i] & ~beaten;
    end
  end

  assign any = |grant;

endmodule
