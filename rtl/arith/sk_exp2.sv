// Base-2 exponential

module sk_exp2
  import sk_arith_pkg::*;
#(
    localparam int LATENCY = 6
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    input  fp32_t in_a,
    output logic  out_valid,
    output fp32_t out_result
);

  // Fixed-point argument: sign, 7 integer and 23 fraction bits
  localparam int FIXED_WIDTH = 31;
  localparam int FIXED_FRAC_WIDTH = 23;
  localparam int INTEGER_WIDTH = FIXED_WIDTH - FIXED_FRAC_WIDTH;
  localparam int INDEX_WIDTH = 7;
  localparam int REMAINDER_WIDTH = FIXED_FRAC_WIDTH - INDEX_WIDTH;
  localparam int MAGNITUDE_WIDTH = FIXED_WIDTH - 1;

  // Exponent that aligns the significand with the fixed-point LSB
  localparam logic [FP32_EXP_WIDTH-1:0] ALIGN_EXP = FP32_EXP_WIDTH'(FP32_BIAS + 6);
  localparam logic [FP32_EXP_WIDTH-1:0] OUT_OF_RANGE_EXP = ALIGN_EXP + 1'b1;

  // Table and polynomial widths
  localparam int BASE_WIDTH = 27;
  localparam int SLOPE_WIDTH = 23;
  localparam int CURVE_WIDTH = 13;
  localparam int CURVE_REMAINDER_SHIFT = 5;
  localparam int CURVE_REMAINDER_WIDTH = REMAINDER_WIDTH - CURVE_REMAINDER_SHIFT;
  localparam int CURVE_TERM_WIDTH = CURVE_WIDTH + CURVE_REMAINDER_WIDTH;
  localparam int CURVE_TERM_SHIFT = 10;
  localparam int PRODUCT_WIDTH = REMAINDER_WIDTH + SLOPE_WIDTH;
  localparam int POLY_SHIFT = 19;
  localparam int POLY_WIDTH = PRODUCT_WIDTH - POLY_SHIFT;
  localparam int ROUND_DROP = BASE_WIDTH - FP32_SIG_WIDTH;
  localparam int EXP_CALC_WIDTH = FP32_EXP_WIDTH + 2;

  typedef enum logic [1:0] {
    SPECIAL_NONE,
    SPECIAL_ZERO,
    SPECIAL_INF,
    SPECIAL_NAN
  } special_e;

  // Convert to fixed point, truncating the magnitude
  fp_class_e in_class;
  logic [FP32_SIG_WIDTH-1:0] in_sig;
  logic [MAGNITUDE_WIDTH-1:0] magnitude;
  logic [FIXED_WIDTH-1:0] fixed;
  special_e in_special;

  always_comb begin
    in_class = fp32_class(in_a.exponent, in_a.fraction);
    in_sig = (in_class == CLASS_ZERO) ? '0 : {1'b1, in_a.fraction};
    magnitude = {in_sig, {(MAGNITUDE_WIDTH - FP32_SIG_WIDTH) {1'b0}}} >> (ALIGN_EXP - in_a.exponent);
    fixed = in_a.sign ? -{1'b0, magnitude} : {1'b0, magnitude};
    if (in_class == CLASS_NAN) begin
      in_special = SPECIAL_NAN;
    end else if ((in_class == CLASS_INF) ||
                 ((in_class == CLASS_NORMAL) && (in_a.exponent >= OUT_OF_RANGE_EXP))) begin
      in_special = in_a.sign ? SPECIAL_ZERO : SPECIAL_INF;
    end else begin
      in_special = SPECIAL_NONE;
    end
  end

  logic [FIXED_WIDTH-1:0] s1_fixed;
  special_e s1_special;

  always_ff @(posedge clk) begin
    s1_fixed   <= fixed;
    s1_special <= in_special;
  end

  // Look up the table and form the curve term
  logic [ BASE_WIDTH-1:0] table_base;
  logic [SLOPE_WIDTH-1:0] table_slope;
  logic [CURVE_WIDTH-1:0] table_curve;

  sk_exp2_table u_table (
      .index(s1_fixed[FIXED_FRAC_WIDTH-1-:INDEX_WIDTH]),
      .base (table_base),
      .slope(table_slope),
      .curve(table_curve)
  );

  // Products are truncated, so their low bits are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CURVE_TERM_WIDTH-1:0] curve_product;
  logic [PRODUCT_WIDTH-1:0] poly_product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign curve_product = table_curve * s1_fixed[REMAINDER_WIDTH-1:CURVE_REMAINDER_SHIFT];

  logic [INTEGER_WIDTH-1:0] s2_integer;
  logic [REMAINDER_WIDTH-1:0] s2_remainder;
  logic [BASE_WIDTH-1:0] s2_base;
  logic [SLOPE_WIDTH-1:0] s2_slope;
  logic [CURVE_TERM_WIDTH-CURVE_TERM_SHIFT-1:0] s2_curve_term;
  special_e s2_special;

  always_ff @(posedge clk) begin
    s2_integer    <= s1_fixed[FIXED_WIDTH-1-:INTEGER_WIDTH];
    s2_remainder  <= s1_fixed[REMAINDER_WIDTH-1:0];
    s2_base       <= table_base;
    s2_slope      <= table_slope;
    s2_curve_term <= curve_product[CURVE_TERM_WIDTH-1:CURVE_TERM_SHIFT];
    s2_special    <= s1_special;
  end

  // Add the curve term to the slope
  logic [INTEGER_WIDTH-1:0] s3_integer;
  logic [REMAINDER_WIDTH-1:0] s3_remainder;
  logic [BASE_WIDTH-1:0] s3_base;
  logic [SLOPE_WIDTH-1:0] s3_slope;
  special_e s3_special;

  always_ff @(posedge clk) begin
    s3_integer   <= s2_integer;
    s3_remainder <= s2_remainder;
    s3_base      <= s2_base;
    s3_slope     <= s2_slope + SLOPE_WIDTH'(s2_curve_term);
    s3_special   <= s2_special;
  end

  // Multiply by the remainder
  logic [INTEGER_WIDTH-1:0] s4_integer;
  logic [BASE_WIDTH-1:0] s4_base;
  logic [POLY_WIDTH-1:0] s4_poly;
  special_e s4_special;

  assign poly_product = s3_remainder * s3_slope;

  always_ff @(posedge clk) begin
    s4_integer <= s3_integer;
    s4_base    <= s3_base;
    s4_poly    <= poly_product[PRODUCT_WIDTH-1:POLY_SHIFT];
    s4_special <= s3_special;
  end

  // Add the table base, whose hidden bit is always set and is not kept
  logic [INTEGER_WIDTH-1:0] s5_integer;
  logic [BASE_WIDTH-2:0] s5_mantissa;
  special_e s5_special;

  always_ff @(posedge clk) begin
    s5_integer  <= s4_integer;
    s5_mantissa <= (BASE_WIDTH - 1)'(s4_base + BASE_WIDTH'(s4_poly));
    s5_special  <= s4_special;
  end

  // Round to nearest even and pack
  // The mantissa stays at or below 2 - 2^-22, so rounding never carries, and the
  // integer part is at most 127, so the result never overflows.
  logic [FP32_FRAC_WIDTH-1:0] kept_fraction;
  logic round_up;
  logic [FP32_FRAC_WIDTH-1:0] rounded_fraction;
  logic [EXP_CALC_WIDTH-1:0] result_exp;
  fp32_t result;

  always_comb begin
    kept_fraction = s5_mantissa[BASE_WIDTH-2-:FP32_FRAC_WIDTH];
    round_up = s5_mantissa[ROUND_DROP-1] & ((|s5_mantissa[ROUND_DROP-2:0]) | kept_fraction[0]);
    rounded_fraction = kept_fraction + FP32_FRAC_WIDTH'(round_up);
    result_exp = EXP_CALC_WIDTH'($signed(s5_integer)) + EXP_CALC_WIDTH'(FP32_BIAS);
    case (s5_special)
      SPECIAL_NAN:  result = FP32_QNAN;
      SPECIAL_INF:  result = fp32_inf(1'b0);
      SPECIAL_ZERO: result = fp32_zero(1'b0);
      default: begin
        if ($signed(result_exp) <= 0) begin
          result = fp32_zero(1'b0);
        end else begin
          result = {1'b0, result_exp[FP32_EXP_WIDTH-1:0], rounded_fraction};
        end
      end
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
