// BF16 multiplier with exact FP32 product

module sk_bf16_mul
  import sk_arith_pkg::*;
#(
    // A 32-bit first operand is a P16 value in an FP32 word
    parameter  int A_WIDTH = BF16_WIDTH,
    localparam int LATENCY = 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    input  logic  [A_WIDTH-1:0] in_a,
    input  bf16_t               in_b,
    output logic                out_valid,
    output fp32_t               out_result
);

  localparam int A_FRAC_WIDTH = A_WIDTH - 1 - FP32_EXP_WIDTH;
  localparam int A_KEPT_WIDTH = (A_WIDTH == FP32_WIDTH) ? P16_FRAC_WIDTH : BF16_FRAC_WIDTH;
  localparam int PRODUCT_WIDTH = A_KEPT_WIDTH + 1 + BF16_SIG_WIDTH;
  localparam int EXP_CALC_WIDTH = FP32_EXP_WIDTH + 2;

  if ((A_WIDTH != BF16_WIDTH) && (A_WIDTH != FP32_WIDTH)) begin : g_width_check
    $error("sk_bf16_mul A_WIDTH must be 16 or 32");
  end

  logic a_sign;
  logic [FP32_EXP_WIDTH-1:0] a_exponent;
  logic [A_FRAC_WIDTH-1:0] a_fraction;
  fp_class_e a_class;
  fp_class_e b_class;
  logic sign;
  logic [PRODUCT_WIDTH-1:0] product;
  logic [EXP_CALC_WIDTH-1:0] product_exp;
  logic [FP32_FRAC_WIDTH-1:0] fraction;
  fp32_t result;
  logic [LATENCY-1:0] stage_load;

  // Classify on the whole fraction
  always_comb begin
    {a_sign, a_exponent, a_fraction} = in_a;
    a_class = (a_exponent == '0) ? CLASS_ZERO :
        (a_exponent != FP32_EXP_MAX) ? CLASS_NORMAL :
        (a_fraction == '0) ? CLASS_INF : CLASS_NAN;
    b_class = bf16_class(in_b.exponent, in_b.fraction);
  end

  // Multiply significands, the product fits FP32 exactly
  // Fraction bits of a P16 operand below its 15 kept bits are not read.
  always_comb begin
    sign = a_sign ^ in_b.sign;
    product = {1'b1, a_fraction[A_FRAC_WIDTH-1-:A_KEPT_WIDTH]} * {1'b1, in_b.fraction};
    product_exp = EXP_CALC_WIDTH'(a_exponent) + EXP_CALC_WIDTH'(in_b.exponent) -
        EXP_CALC_WIDTH'(FP32_BIAS);
    if (product[PRODUCT_WIDTH-1]) begin
      fraction = FP32_FRAC_WIDTH'(product[PRODUCT_WIDTH-2:0]) << (FP32_SIG_WIDTH - PRODUCT_WIDTH);
      product_exp = product_exp + 1'b1;
    end else begin
      fraction = FP32_FRAC_WIDTH'(product[PRODUCT_WIDTH-3:0]) << (FP32_SIG_WIDTH - PRODUCT_WIDTH + 1);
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
    if (stage_load[0]) begin
      out_result <= result;
    end
  end

  sk_arith_valid_pipe #(
      .DEPTH(LATENCY)
  ) u_valid_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .stage_load(stage_load),
      .out_valid(out_valid)
  );

endmodule
