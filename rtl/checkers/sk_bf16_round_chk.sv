// BF16 and P16 rounding checker

module sk_bf16_round_chk
  import sk_arith_pkg::*;
#(
    parameter int LATENCY   = 1,
    parameter int OUT_WIDTH = BF16_WIDTH
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    // Operands are watched whole, only some fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input fp32_t                 in_a,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  [OUT_WIDTH-1:0] out_result,
    input logic                  out_valid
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

  localparam int FRAC_WIDTH = OUT_WIDTH - 1 - FP32_EXP_WIDTH;
  localparam logic [OUT_WIDTH-1:0] QNAN = (OUT_WIDTH == FP32_WIDTH) ?
      OUT_WIDTH'(FP32_QNAN) : OUT_WIDTH'(BF16_QNAN);

  logic out_sign;
  logic [FP32_EXP_WIDTH-1:0] out_exponent;
  logic [FRAC_WIDTH-1:0] out_fraction;

  assign {out_sign, out_exponent, out_fraction} = out_result;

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
      out_valid && (out_exponent == '0) |-> (out_fraction == '0));

  a_canonical_nan :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid && (out_exponent == FP32_EXP_MAX) && (out_fraction != '0) |-> (out_result == QNAN));

  // Only 15 fraction bits of a P16 result survive
  if (OUT_WIDTH == FP32_WIDTH) begin : g_p16
    a_short_fraction :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        out_valid |-> (out_fraction[FP32_FRAC_WIDTH-P16_FRAC_WIDTH-1:0] == '0));
  end

  // Sign of a number result
  a_sign :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(
      past_valid
  )) out_valid && (out_result != QNAN) |-> (out_sign == $past(
      in_a.sign, LATENCY
  )));

endmodule
