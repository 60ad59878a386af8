// FP32 adder tree checker

module sk_fp32_add_tree_chk
  import sk_arith_pkg::*;
#(
    parameter int INPUTS  = 2,
    parameter int LATENCY = 2
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input fp32_t [INPUTS-1:0] in_data,
    input fp32_t out_result,
    input logic out_valid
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

  // All-zero lanes give +0
  a_zero_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      in_valid && (in_data == '0) |-> ##LATENCY (out_result == '0));

endmodule
