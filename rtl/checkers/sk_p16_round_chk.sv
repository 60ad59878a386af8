// P16 rounding checker

module sk_p16_round_chk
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

  // Latency
  a_latency_forward :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid);

  a_latency_backward :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, LATENCY));

  // Result encoding
  a_no_subnormal :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && (out_result.exponent == '0) |-> (out_result.fraction == '0));

  a_canonical_nan :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && (out_result.exponent == FP32_EXP_MAX) && (out_result.fraction != '0) |->
      (out_result == FP32_QNAN));

  // Only 15 fraction bits survive
  a_short_fraction :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (out_result.fraction[FP32_FRAC_WIDTH-P16_FRAC_WIDTH-1:0] == '0));

  a_sign :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && (out_result != FP32_QNAN) |-> (out_result.sign == $past(
      in_a.sign, LATENCY
  )));

endmodule
