// Arithmetic checker reset tracking

module sk_arith_reset_chk #(
    parameter int LATENCY = 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic reset_seen,
    output logic past_valid
);

  // High from the first reset on
  sk_reset_chk #(
      .DEPTH(0)
  ) u_reset_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .past_valid(reset_seen)
  );

  // High once the last LATENCY edges have sampled rst_n high, for the checks that compare
  // data LATENCY edges back
  sk_reset_chk #(
      .DEPTH(LATENCY)
  ) u_past_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .past_valid(past_valid)
  );

endmodule
