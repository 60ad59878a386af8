// FP8 quantizer checker

module sk_fp8_quant_chk
  import sk_arith_pkg::*;
#(
    parameter int LATENCY = 1
) (
    input logic  clk,
    input logic  rst_n,
    input logic  in_valid,
    // Operands are watched whole, only some fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input bf16_t in_value,
    input fp32_t in_scale,
    /* verilator lint_on UNUSEDSIGNAL */
    input e4m3_t out_code,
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

  // NaN is always the positive code
  a_positive_nan :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid |-> (out_code != 8'hFF));

  // Finite inputs never give NaN
  a_finite :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      in_valid && (in_value.exponent != FP32_EXP_MAX) && (in_scale.exponent != FP32_EXP_MAX) |->
      ##LATENCY (out_code != E4M3_NAN));

endmodule
