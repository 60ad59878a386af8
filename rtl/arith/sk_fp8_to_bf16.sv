// FP8 E4M3 to BF16 conversion

module sk_fp8_to_bf16
  import sk_arith_pkg::*;
(
    input  e4m3_t in_code,
    output bf16_t out_result
);

  // E4M3 exponent field plus this offset gives the BF16 exponent
  localparam int EXP_OFFSET = FP32_BIAS - E4M3_BIAS;

  localparam logic [FP32_EXP_WIDTH-1:0] SUBNORMAL_EXP = FP32_EXP_WIDTH'(EXP_OFFSET);
  localparam int PAD_WIDTH = BF16_FRAC_WIDTH - E4M3_FRAC_WIDTH;

  // Map normals directly and renormalize subnormals
  always_comb begin
    if (in_code == E4M3_NAN || in_code == {1'b1, E4M3_NAN[E4M3_WIDTH-2:0]}) begin
      out_result = BF16_QNAN;
    end else if (in_code.exponent != '0) begin
      out_result = {
        in_code.sign,
        FP32_EXP_WIDTH'(in_code.exponent) + FP32_EXP_WIDTH'(EXP_OFFSET),
        in_code.fraction,
        {PAD_WIDTH{1'b0}}
      };
    end else if (in_code.fraction[2]) begin
      out_result = {in_code.sign, SUBNORMAL_EXP, in_code.fraction[1:0], {(PAD_WIDTH + 1) {1'b0}}};
    end else if (in_code.fraction[1]) begin
      out_result = {
        in_code.sign, SUBNORMAL_EXP - 8'd1, in_code.fraction[0], {(PAD_WIDTH + 2) {1'b0}}
      };
    end else if (in_code.fraction[0]) begin
      out_result = {in_code.sign, SUBNORMAL_EXP - 8'd2, {BF16_FRAC_WIDTH{1'b0}}};
    end else begin
      out_result = {in_code.sign, {(BF16_WIDTH - 1) {1'b0}}};
    end
  end

endmodule
