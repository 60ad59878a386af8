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

  // Latency
  a_latency_forward :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid);

  a_latency_backward :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, LATENCY));

  // NaN is always the positive code
  a_positive_nan :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (out_code != 8'hFF));

  // Finite inputs never give NaN
  a_finite :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && (in_value.exponent != FP32_EXP_MAX) && (in_scale.exponent != FP32_EXP_MAX) |->
      ##LATENCY (out_code != E4M3_NAN));

endmodule
