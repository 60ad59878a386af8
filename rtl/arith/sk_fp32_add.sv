// FP32 adder

module sk_fp32_add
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

  // Significand plus guard, round and sticky bits, then a carry bit
  localparam int ALIGN_WIDTH = FP32_SIG_WIDTH + 3;
  localparam int SUM_WIDTH = ALIGN_WIDTH + 1;
  localparam int SHIFT_WIDTH = $clog2(ALIGN_WIDTH + 1);
  localparam int EXP_CALC_WIDTH = FP32_EXP_WIDTH + 2;

  logic [LATENCY-1:0] stage_load;

  fp_class_e a_class;
  fp_class_e b_class;
  logic [FP32_SIG_WIDTH-1:0] a_sig;
  logic [FP32_SIG_WIDTH-1:0] b_sig;
  logic swap;
  logic effective_sub;
  logic [FP32_EXP_WIDTH-1:0] big_exp;
  logic [FP32_EXP_WIDTH-1:0] small_exp;
  logic [FP32_SIG_WIDTH-1:0] big_sig;
  logic [FP32_SIG_WIDTH-1:0] small_sig;
  logic big_sign;
  logic small_sign;
  logic [FP32_EXP_WIDTH-1:0] exp_diff;
  logic [SHIFT_WIDTH-1:0] align_shift;
  logic [2*ALIGN_WIDTH-1:0] align_wide;
  logic [ALIGN_WIDTH-1:0] small_aligned;
  logic [SUM_WIDTH:0] forward_sum;
  logic [SUM_WIDTH-1:0] reverse_diff;
  logic [SUM_WIDTH-1:0] magnitude;
  logic result_sign;
  logic nan_result;
  logic inf_result;
  logic inf_sign;

  // Unpack with subnormals read as zero
  always_comb begin
    a_class = fp32_class(in_a.exponent, in_a.fraction);
    b_class = fp32_class(in_b.exponent, in_b.fraction);
    a_sig   = (a_class == CLASS_ZERO) ? '0 : {1'b1, in_a.fraction};
    b_sig   = (b_class == CLASS_ZERO) ? '0 : {1'b1, in_b.fraction};
  end

  // Order operands by exponent
  always_comb begin
    swap          = in_b.exponent > in_a.exponent;
    effective_sub = in_a.sign ^ in_b.sign;
    big_exp       = swap ? in_b.exponent : in_a.exponent;
    small_exp     = swap ? in_a.exponent : in_b.exponent;
    big_sig       = swap ? b_sig : a_sig;
    small_sig     = swap ? a_sig : b_sig;
    big_sign      = swap ? in_b.sign : in_a.sign;
    small_sign    = swap ? in_a.sign : in_b.sign;
  end

  // Align the smaller operand and fold the lost bits into sticky
  always_comb begin
    exp_diff = big_exp - small_exp;
    align_shift = (exp_diff > FP32_EXP_WIDTH'(ALIGN_WIDTH)) ?
        SHIFT_WIDTH'(ALIGN_WIDTH) : exp_diff[SHIFT_WIDTH-1:0];
    align_wide = {small_sig, 3'b000, {ALIGN_WIDTH{1'b0}}} >> align_shift;
    small_aligned = align_wide[2*ALIGN_WIDTH-1:ALIGN_WIDTH];
    small_aligned[0] = small_aligned[0] | (|align_wide[ALIGN_WIDTH-1:0]);
  end

  // Add or subtract magnitudes
  // Equal exponents can leave the forward difference negative, so the
  // reverse difference of the unshifted significands is formed alongside.
  always_comb begin
    if (effective_sub) begin
      forward_sum = {2'b00, big_sig, 3'b000} - {2'b00, small_aligned};
    end else begin
      forward_sum = {2'b00, big_sig, 3'b000} + {2'b00, small_aligned};
    end
    reverse_diff = {1'b0, small_sig, 3'b000} - {1'b0, big_sig, 3'b000};
    if (forward_sum[SUM_WIDTH]) begin
      magnitude   = reverse_diff;
      result_sign = small_sign;
    end else begin
      magnitude   = forward_sum[SUM_WIDTH-1:0];
      result_sign = big_sign;
    end
  end

  // Detect special operands
  always_comb begin
    nan_result = (a_class == CLASS_NAN) || (b_class == CLASS_NAN) ||
        ((a_class == CLASS_INF) && (b_class == CLASS_INF) && effective_sub);
    inf_result = (a_class == CLASS_INF) || (b_class == CLASS_INF);
    inf_sign = (a_class == CLASS_INF) ? in_a.sign : in_b.sign;
  end

  // Register the aligned sum
  logic [SUM_WIDTH-1:0] s1_magnitude;
  logic [FP32_EXP_WIDTH-1:0] s1_exp;
  logic s1_sign;
  logic s1_zero_sign;
  logic s1_nan;
  logic s1_inf;
  logic s1_inf_sign;

  always_ff @(posedge clk) begin
    if (stage_load[0]) begin
      s1_magnitude <= magnitude;
      s1_exp       <= big_exp;
      s1_sign      <= result_sign;
      s1_zero_sign <= in_a.sign & in_b.sign;
      s1_nan       <= nan_result;
      s1_inf       <= inf_result;
      s1_inf_sign  <= inf_sign;
    end
  end

  // Normalize a cancellation on the near path
  // Two or more leading zeros only arise when the exponents differed by at most
  // one, so the guard bits are exact there and the near path skips rounding.
  logic [SHIFT_WIDTH-1:0] leading_zeros;
  logic near_path;
  logic [FP32_FRAC_WIDTH-1:0] near_fraction;
  logic [EXP_CALC_WIDTH-1:0] near_exp;

  sk_arith_lzc #(
      .WIDTH(ALIGN_WIDTH)
  ) u_lzc (
      .value(s1_magnitude[ALIGN_WIDTH-1:0]),
      .count(leading_zeros)
  );

  always_comb begin
    near_path = s1_magnitude[SUM_WIDTH-1-:3] == 3'b000;
    near_fraction = FP32_FRAC_WIDTH'((s1_magnitude[ALIGN_WIDTH-1:0] << leading_zeros) >> 3);
    near_exp = EXP_CALC_WIDTH'(s1_exp) - EXP_CALC_WIDTH'(leading_zeros);
  end

  // Round on the far path, where at most one bit of normalization is needed
  logic [FP32_SIG_WIDTH-1:0] far_kept;
  logic guard_bit;
  logic sticky_bit;
  logic [EXP_CALC_WIDTH-1:0] far_exp;
  logic round_up;
  logic [FP32_SIG_WIDTH:0] far_incremented;
  logic [FP32_SIG_WIDTH:0] far_sig;

  always_comb begin
    if (s1_magnitude[SUM_WIDTH-1]) begin
      far_kept   = s1_magnitude[SUM_WIDTH-1-:FP32_SIG_WIDTH];
      guard_bit  = s1_magnitude[3];
      sticky_bit = |s1_magnitude[2:0];
      far_exp    = EXP_CALC_WIDTH'(s1_exp) + 1'b1;
    end else if (s1_magnitude[SUM_WIDTH-2]) begin
      far_kept   = s1_magnitude[SUM_WIDTH-2-:FP32_SIG_WIDTH];
      guard_bit  = s1_magnitude[2];
      sticky_bit = |s1_magnitude[1:0];
      far_exp    = EXP_CALC_WIDTH'(s1_exp);
    end else begin
      far_kept   = s1_magnitude[SUM_WIDTH-3-:FP32_SIG_WIDTH];
      guard_bit  = s1_magnitude[1];
      sticky_bit = s1_magnitude[0];
      far_exp    = EXP_CALC_WIDTH'(s1_exp) - 1'b1;
    end
    round_up = guard_bit & (sticky_bit | far_kept[0]);
    far_incremented = {1'b0, far_kept} + 1'b1;
    far_sig = round_up ? far_incremented : {1'b0, far_kept};
  end

  // Select the path and pack
  logic [FP32_FRAC_WIDTH-1:0] final_fraction;
  logic [EXP_CALC_WIDTH-1:0] final_exp;
  fp32_t result;

  always_comb begin
    if (near_path) begin
      final_fraction = near_fraction;
      final_exp = near_exp;
    end else begin
      final_fraction = far_sig[FP32_FRAC_WIDTH-1:0];
      final_exp = far_exp + EXP_CALC_WIDTH'(far_sig[FP32_SIG_WIDTH]);
    end
    if (s1_nan) begin
      result = FP32_QNAN;
    end else if (s1_inf) begin
      result = fp32_inf(s1_inf_sign);
    end else if (s1_magnitude == '0) begin
      result = fp32_zero(s1_zero_sign);
    end else if ($signed(final_exp) <= 0) begin
      result = fp32_zero(s1_sign);
    end else if ($signed(final_exp) >= $signed(EXP_CALC_WIDTH'(FP32_EXP_MAX))) begin
      result = fp32_inf(s1_sign);
    end else begin
      result = {s1_sign, final_exp[FP32_EXP_WIDTH-1:0], final_fraction};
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
