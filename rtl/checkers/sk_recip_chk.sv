// Reciprocal checker

module sk_recip_chk
  import sk_arith_pkg::*;
#(
    parameter int LATENCY = 1
) (
    input logic  clk,
    input logic  rst_n,
    input logic  in_valid,
    // Operands are watched whole, only some fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input fp32_t in_a,
    /* verilator lint_on UNUSEDSIGNAL */
    input fp32_t out_result,
    input logic  out_valid
);

  // Judge nothing before the first reset or across one
  logic reset_seen;
  logic past_valid;

  sk_arith_reset_chk #(
      .LATENCY(LATENCY)
  ) u_reset_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen),
      .past_valid(past_valid)
  );

  // Latency
  a_latency_forward :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_valid |-> ##LATENCY out_valid);

  // A reset drops the vectors in flight, so no output follows within LATENCY edges of it
  a_latency_backward :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid |-> past_valid && $past(
      in_valid, LATENCY
  ));

  // Result encoding
  a_no_subnormal :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid && (out_result.exponent == '0) |-> (out_result.fraction == '0));

  a_canonical_nan :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid && (out_result.exponent == FP32_EXP_MAX) && (out_result.fraction != '0) |->
      (out_result == FP32_QNAN));

  // Sign passes through
  a_sign :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      past_valid
  )) out_valid && (out_result != FP32_QNAN) |-> (out_result.sign == $past(
      in_a.sign, LATENCY
  )));

endmodule
