// P16 by BF16 multiplier with exact FP32 product

module sk_p16_mul
  import sk_arith_pkg::*;
#(
    localparam int LATENCY = 1
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    input  fp32_t in_a,
    input  bf16_t in_b,
    output logic  out_valid,
    output fp32_t out_result
);

  localparam int PRODUCT_WIDTH = P16_SIG_WIDTH + BF16_SIG_WIDTH;
  localparam int EXP_CALC_WIDTH = FP32_EXP_WIDTH + 2;

  fp_class_e a_class;
  fp_class_e b_class;
  logic sign;
  logic [PRODUCT_WIDTH-1:0] product;
  logic [EXP_CALC_WIDTH-1:0] product_exp;
  logic [FP32_FRAC_WIDTH-1:0] fraction;
  fp32_t result;

  // Multiply significands, the low fraction bits of the P16 operand are not read
  always_comb begin
    a_class = fp32_class(in_a.exponent, in_a.fraction);
    b_class = bf16_class(in_b.exponent, in_b.fraction);
    sign = in_a.sign ^ in_b.sign;
    product = {1'b1, in_a.fraction[FP32_FRAC_WIDTH-1-:P16_FRAC_WIDTH]} * {1'b1, in_b.fraction};
    product_exp = EXP_CALC_WIDTH'(in_a.exponent) + EXP_CALC_WIDTH'(in_b.exponent) -
        EXP_CALC_WIDTH'(FP32_BIAS);
    if (product[PRODUCT_WIDTH-1]) begin
      fraction = product[PRODUCT_WIDTH-2:0];
      product_exp = product_exp + 1'b1;
    end else begin
      fraction = {product[PRODUCT_WIDTH-3:0], 1'b0};
    end
  end

  // Handle specials, flush and overflow
  always_comb begin
    if ((a_class == CLASS_NAN) || (b_class == CLASS_NAN) ||
        ((a_class == CLASS_INF) && (b_class == CLASS_ZERO)) ||
        ((a_class == CLASS_ZERO) && (b_class == CLASS_INF))) begin
      result = FP32_QNAN;
    end else if ((a_class == CLASS_INF) || (b_class == CLASS_INF)) begin
      result = fp32_inf(sign);
    end else if ((a_class == CLASS_ZERO) || (b_class == CLASS_ZERO) || ($signed(
            product_exp
        ) <= 0)) begin
      result = fp32_zero(sign);
    end else if ($signed(product_exp) >= $signed(EXP_CALC_WIDTH'(FP32_EXP_MAX))) begin
      result = fp32_inf(sign);
    end else begin
      result = {sign, product_exp[FP32_EXP_WIDTH-1:0], fraction};
    end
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
