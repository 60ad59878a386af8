// FP32 to BF16 rounding

module sk_bf16_round
  import sk_arith_pkg::*;
#(
    localparam int LATENCY = 1
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    input  fp32_t in_a,
    output logic  out_valid,
    output bf16_t out_result
);

  localparam int DROP_WIDTH = FP32_FRAC_WIDTH - BF16_FRAC_WIDTH;
  localparam int FIELD_WIDTH = FP32_EXP_WIDTH + BF16_FRAC_WIDTH;

  fp_class_e a_class;
  logic guard_bit;
  logic sticky_bit;
  logic round_up;
  logic [FIELD_WIDTH-1:0] rounded_field;
  bf16_t result;

  // Round on the joined exponent and fraction so a carry bumps the exponent
  // A carry out of exponent 254 lands on the infinity encoding.
  always_comb begin
    a_class = fp32_class(in_a.exponent, in_a.fraction);
    guard_bit = in_a.fraction[DROP_WIDTH-1];
    sticky_bit = |in_a.fraction[DROP_WIDTH-2:0];
    round_up = guard_bit & (sticky_bit | in_a.fraction[DROP_WIDTH]);
    rounded_field = {in_a.exponent, in_a.fraction[FP32_FRAC_WIDTH-1:DROP_WIDTH]} +
        FIELD_WIDTH'(round_up);
    case (a_class)
      CLASS_NAN: result = BF16_QNAN;
      CLASS_ZERO: result = {in_a.sign, {FIELD_WIDTH{1'b0}}};
      CLASS_INF: result = {in_a.sign, FP32_EXP_MAX, {BF16_FRAC_WIDTH{1'b0}}};
      default: result = {in_a.sign, rounded_field};
    endcase
  end

  always_ff @(posedge clk) begin
    out_result <= result;
  end

  sk_arith_valid_pipe #(
      .DEPTH(LATENCY)
  ) u_valid_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .out_valid(out_valid)
  );

endmodule
