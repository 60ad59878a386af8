// FP32 multiplier

module sk_fp32_mul
  import sk_arith_pkg::*;
#(
    localparam int LATENCY = 2
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    input  fp32_t in_a,
    input  fp32_t in_b,
    output logic  out_valid,
    output fp32_t out_result
);

  localparam int PRODUCT_WIDTH = 2 * FP32_SIG_WIDTH;
  localparam int HALF_WIDTH = FP32_SIG_WIDTH / 2;
  localparam int PARTIAL_WIDTH = FP32_SIG_WIDTH + HALF_WIDTH;
  localparam int EXP_CALC_WIDTH = FP32_EXP_WIDTH + 2;

  logic [LATENCY-1:0] stage_load;

  fp_class_e a_class;
  fp_class_e b_class;
  logic [FP32_SIG_WIDTH-1:0] a_sig;
  logic [FP32_SIG_WIDTH-1:0] b_sig;

  // Unpack with subnormals read as zero
  always_comb begin
    a_class = fp32_class(in_a.exponent, in_a.fraction);
    b_class = fp32_class(in_b.exponent, in_b.fraction);
    a_sig   = {1'b1, in_a.fraction};
    b_sig   = {1'b1, in_b.fraction};
  end

  // Multiply by each half of the second significand and add exponents
  // The halves are summed in stage 2, which keeps the 24 x 24 product out of
  // a single cycle.
  logic [PARTIAL_WIDTH-1:0] s1_partial_low;
  logic [PARTIAL_WIDTH-1:0] s1_partial_high;
  logic [EXP_CALC_WIDTH-1:0] s1_exp;
  logic s1_sign;
  logic s1_nan;
  logic s1_inf;
  logic s1_zero;

  always_ff @(posedge clk) begin
    if (stage_load[0]) begin
      s1_partial_low <= a_sig * b_sig[HALF_WIDTH-1:0];
      s1_partial_high <= a_sig * b_sig[FP32_SIG_WIDTH-1:HALF_WIDTH];
      s1_exp <= EXP_CALC_WIDTH'(in_a.exponent) + EXP_CALC_WIDTH'(in_b.exponent) -
          EXP_CALC_WIDTH'(FP32_BIAS);
      s1_sign <= in_a.sign ^ in_b.sign;
      s1_nan <= (a_class == CLASS_NAN) || (b_class == CLASS_NAN) ||
          ((a_class == CLASS_INF) && (b_class == CLASS_ZERO)) ||
          ((a_class == CLASS_ZERO) && (b_class == CLASS_INF));
      s1_inf <= (a_class == CLASS_INF) || (b_class == CLASS_INF);
      s1_zero <= (a_class == CLASS_ZERO) || (b_class == CLASS_ZERO);
    end
  end

  // Sum the partial products and normalize the product in [1, 4)
  logic [PRODUCT_WIDTH-1:0] product;
  logic [FP32_SIG_WIDTH-1:0] kept_sig;
  logic guard_bit;
  logic sticky_bit;
  logic [EXP_CALC_WIDTH-1:0] norm_exp;

  always_comb begin
    product = {s1_partial_high, {HALF_WIDTH{1'b0}}} + PRODUCT_WIDTH'(s1_partial_low);
    if (product[PRODUCT_WIDTH-1]) begin
      kept_sig   = product[PRODUCT_WIDTH-1-:FP32_SIG_WIDTH];
      guard_bit  = product[FP32_SIG_WIDTH-1];
      sticky_bit = |product[FP32_SIG_WIDTH-2:0];
      norm_exp   = s1_exp + 1'b1;
    end else begin
      kept_sig   = product[PRODUCT_WIDTH-2-:FP32_SIG_WIDTH];
      guard_bit  = product[FP32_SIG_WIDTH-2];
      sticky_bit = |product[FP32_SIG_WIDTH-3:0];
      norm_exp   = s1_exp;
    end
  end

  // Round to nearest even and pack
  logic round_up;
  logic [FP32_SIG_WIDTH:0] incremented_sig;
  logic [FP32_SIG_WIDTH:0] rounded_sig;
  logic [EXP_CALC_WIDTH-1:0] final_exp;
  fp32_t result;

  always_comb begin
    round_up    = guard_bit & (sticky_bit | kept_sig[0]);
    incremented_sig = {1'b0, kept_sig} + 1'b1;
    rounded_sig = round_up ? incremented_sig : {1'b0, kept_sig};
    final_exp   = norm_exp + EXP_CALC_WIDTH'(rounded_sig[FP32_SIG_WIDTH]);
    if (s1_nan) begin
      result = FP32_QNAN;
    end else if (s1_inf) begin
      result = fp32_inf(s1_sign);
    end else if (s1_zero || $signed(final_exp) <= 0) begin
      result = fp32_zero(s1_sign);
    end else if ($signed(final_exp) >= $signed(EXP_CALC_WIDTH'(FP32_EXP_MAX))) begin
      result = fp32_inf(s1_sign);
    end else begin
      result = {s1_sign, final_exp[FP32_EXP_WIDTH-1:0], rounded_sig[FP32_FRAC_WIDTH-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (stage_load[1]) begin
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
