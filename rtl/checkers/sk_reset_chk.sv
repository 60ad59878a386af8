// Checker reset tracking

module sk_reset_chk #(
    parameter int DEPTH = 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic past_valid
);

  // Stay quiet until the first reset
  // A clock rising from X at time 0 is an edge, and the random state before
  // reset would otherwise break the assertions on it.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Record the edges out of reset
  // The values sampled at a reset edge are those from before the reset, so a property that
  // looks back DEPTH edges is judged only once that many edges have sampled rst_n high.
  if (DEPTH == 0) begin : g_seen
    assign past_valid = reset_seen;
  end else begin : g_history
    /* verilator lint_off PROCASSINIT */
    logic [DEPTH-1:0] history = '0;
    /* verilator lint_on PROCASSINIT */

    always_ff @(posedge clk) begin
      history <= DEPTH'({history, rst_n && reset_seen});
    end

    assign past_valid = &history;
  end

endmodule
