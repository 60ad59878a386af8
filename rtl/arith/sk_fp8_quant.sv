// BF16 to FP8 E4M3 quantizer

module sk_fp8_quant
  import sk_arith_pkg::*;
#(
    localparam int LATENCY = 2
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    input  bf16_t in_value,
    input  fp32_t in_scale,
    output logic  out_valid,
    output e4m3_t out_code
);

  localparam int PRODUCT_WIDTH = BF16_SIG_WIDTH + FP32_SIG_WIDTH;
  localparam int EXP_CALC_WIDTH = FP32_EXP_WIDTH + 2;
  localparam int DROP_WIDTH = FP32_FRAC_WIDTH - E4M3_FRAC_WIDTH;
  localparam int E4M3_MAG_WIDTH = E4M3_WIDTH - 1;
  localparam int SUBNORMAL_SHIFT_WIDTH = 3;

  logic [LATENCY-1:0] stage_load;

  // Lowest FP32 exponent of an E4M3 normal, and first one that saturates
  localparam logic [FP32_EXP_WIDTH-1:0] NORMAL_MIN_EXP = FP32_EXP_WIDTH'(FP32_BIAS - E4M3_BIAS + 1);
  localparam logic [FP32_EXP_WIDTH-1:0] SATURATE_EXP = FP32_EXP_WIDTH'(FP32_BIAS + 9);

  fp_class_e value_class;
  fp_class_e scale_class;

  // Multiply by the inverse scale
  always_comb begin
    value_class = bf16_class(in_value.exponent, in_value.fraction);
    scale_class = fp32_class(in_scale.exponent, in_scale.fraction);
  end

  logic s1_sign;
  logic [PRODUCT_WIDTH-1:0] s1_product;
  logic [EXP_CALC_WIDTH-1:0] s1_exp;
  logic s1_nan;
  logic s1_inf;
  logic s1_zero;

  always_ff @(posedge clk) begin
    if (stage_load[0]) begin
      s1_sign <= in_value.sign ^ in_scale.sign;
      s1_product <= {1'b1, in_value.fraction} * {1'b1, in_scale.fraction};
      s1_exp <= EXP_CALC_WIDTH'(in_value.exponent) + EXP_CALC_WIDTH'(in_scale.exponent) -
          EXP_CALC_WIDTH'(FP32_BIAS);
      s1_nan <= (value_class == CLASS_NAN) || (scale_class == CLASS_NAN) ||
          ((value_class == CLASS_INF) && (scale_class == CLASS_ZERO)) ||
          ((value_class == CLASS_ZERO) && (scale_class == CLASS_INF));
      s1_inf <= (value_class == CLASS_INF) || (scale_class == CLASS_INF);
      s1_zero <= (value_class == CLASS_ZERO) || (scale_class == CLASS_ZERO);
    end
  end

  // Round the product to FP32
  logic [FP32_SIG_WIDTH-1:0] kept_sig;
  logic guard_bit;
  logic sticky_bit;
  logic [EXP_CALC_WIDTH-1:0] product_exp;
  logic round_up;
  logic [FP32_SIG_WIDTH:0] rounded_sig;
  logic [EXP_CALC_WIDTH-1:0] rounded_exp;
  fp32_t scaled;

  always_comb begin
    if (s1_product[PRODUCT_WIDTH-1]) begin
      kept_sig = s1_product[PRODUCT_WIDTH-1-:FP32_SIG_WIDTH];
      guard_bit = s1_product[PRODUCT_WIDTH-FP32_SIG_WIDTH-1];
      sticky_bit = |s1_product[PRODUCT_WIDTH-FP32_SIG_WIDTH-2:0];
      product_exp = s1_exp + 1'b1;
    end else begin
      kept_sig = s1_product[PRODUCT_WIDTH-2-:FP32_SIG_WIDTH];
      guard_bit = s1_product[PRODUCT_WIDTH-FP32_SIG_WIDTH-2];
      sticky_bit = |s1_product[PRODUCT_WIDTH-FP32_SIG_WIDTH-3:0];
      product_exp = s1_exp;
    end
    round_up = guard_bit & (sticky_bit | kept_sig[0]);
    rounded_sig = {1'b0, kept_sig} + (FP32_SIG_WIDTH + 1)'(round_up);
    rounded_exp = product_exp + EXP_CALC_WIDTH'(rounded_sig[FP32_SIG_WIDTH]);
    if (s1_nan) begin
      scaled = FP32_QNAN;
    end else if (s1_inf) begin
      scaled = fp32_inf(s1_sign);
    end else if (s1_zero || ($signed(rounded_exp) <= 0)) begin
      scaled = fp32_zero(s1_sign);
    end else if ($signed(rounded_exp) >= $signed(EXP_CALC_WIDTH'(FP32_EXP_MAX))) begin
      scaled = fp32_inf(s1_sign);
    end else begin
      scaled = {s1_sign, rounded_exp[FP32_EXP_WIDTH-1:0], rounded_sig[FP32_FRAC_WIDTH-1:0]};
    end
  end

  // Round into the E4M3 normal range
  logic [E4M3_MAG_WIDTH-1:0] normal_kept;
  logic normal_round_up;
  logic [E4M3_MAG_WIDTH:0] normal_magnitude;

  always_comb begin
    normal_kept = {
      E4M3_EXP_WIDTH'(scaled.exponent - NORMAL_MIN_EXP + 1'b1),
      scaled.fraction[FP32_FRAC_WIDTH-1-:E4M3_FRAC_WIDTH]
    };
    normal_round_up = scaled.fraction[DROP_WIDTH-1] &
        ((|scaled.fraction[DROP_WIDTH-2:0]) | scaled.fraction[DROP_WIDTH]);
    normal_magnitude = {1'b0, normal_kept} + (E4M3_MAG_WIDTH + 1)'(normal_round_up);
  end

  // Round into the E4M3 subnormal range, units of 2^-9
  // Shifts past 5 keep the result at zero, so the shift is clamped there.
  logic [FP32_EXP_WIDTH-1:0] subnormal_gap;
  logic [SUBNORMAL_SHIFT_WIDTH-1:0] subnormal_shift;
  logic [2*FP32_SIG_WIDTH-1:0] subnormal_wide;
  logic [E4M3_FRAC_WIDTH-1:0] subnormal_kept;
  logic subnormal_round_up;
  logic [E4M3_FRAC_WIDTH:0] subnormal_magnitude;

  always_comb begin
    subnormal_gap = NORMAL_MIN_EXP - scaled.exponent;
    subnormal_shift = (subnormal_gap > 8'd5) ? 3'd5 : subnormal_gap[SUBNORMAL_SHIFT_WIDTH-1:0];
    subnormal_wide = {1'b1, scaled.fraction, {FP32_SIG_WIDTH{1'b0}}} >>
        (FP32_SIG_WIDTH - E4M3_FRAC_WIDTH - 1 + int'(subnormal_shift));
    subnormal_kept = subnormal_wide[FP32_SIG_WIDTH+:E4M3_FRAC_WIDTH];
    subnormal_round_up = subnormal_wide[FP32_SIG_WIDTH-1] &
        ((|subnormal_wide[FP32_SIG_WIDTH-2:0]) | subnormal_kept[0]);
    subnormal_magnitude = {1'b0, subnormal_kept} + (E4M3_FRAC_WIDTH + 1)'(subnormal_round_up);
  end

  // Select, saturate and pack
  fp_class_e scaled_class;
  e4m3_t code;

  always_comb begin
    scaled_class = fp32_class(scaled.exponent, scaled.fraction);
    if (scaled_class == CLASS_NAN) begin
      code = E4M3_NAN;
    end else if (scaled_class == CLASS_ZERO) begin
      code = {scaled.sign, {E4M3_MAG_WIDTH{1'b0}}};
    end else if ((scaled_class == CLASS_INF) || (scaled.exponent >= SATURATE_EXP)) begin
      code = {scaled.sign, E4M3_MAX_MAGNITUDE};
    end else if (scaled.exponent >= NORMAL_MIN_EXP) begin
      code = {
        scaled.sign,
        (normal_magnitude > (E4M3_MAG_WIDTH + 1)'(E4M3_MAX_MAGNITUDE)) ?
            E4M3_MAX_MAGNITUDE : normal_magnitude[E4M3_MAG_WIDTH-1:0]
      };
    end else begin
      code = {scaled.sign, E4M3_MAG_WIDTH'(subnormal_magnitude)};
    end
  end

  always_ff @(posedge clk) begin
    if (stage_load[1]) begin
      out_code <= code;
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
