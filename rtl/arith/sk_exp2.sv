// Base-2 exponential

module sk_exp2
  import sk_arith_pkg::*;
#(
    // Read by users and by the bound checker
    /* verilator lint_off UNUSEDPARAM */
    localparam int LATENCY = 6
    /* verilator lint_on UNUSEDPARAM */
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
  localparam int CURVE_TERM_SHIFT = 10;
  localparam int POLY_SHIFT = 19;
  localparam int ROUND_DROP = BASE_WIDTH - FP32_SIG_WIDTH;
  localparam int EXP_CALC_WIDTH = FP32_EXP_WIDTH + 2;

  typedef enum logic [1:0] {
    SPECIAL_NONE,
    SPECIAL_ZERO,
    SPECIAL_INF,
    SPECIAL_NAN
  } special_e;

  localparam int SIDE_WIDTH = INTEGER_WIDTH + $bits(special_e);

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

  // Register the argument
  logic fixed_valid;
  logic [FIXED_WIDTH-1:0] s1_fixed;
  special_e s1_special;
  logic fixed_load;

  always_ff @(posedge clk) begin
    if (fixed_load) begin
      s1_fixed   <= fixed;
      s1_special <= in_special;
    end
  end

  sk_arith_valid_pipe #(
      .DEPTH(1)
  ) u_fixed_valid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .stage_load(fixed_load),
      .out_valid(fixed_valid)
  );

  // Look up the table and evaluate the polynomial
  logic [BASE_WIDTH-1:0] table_base;
  logic [SLOPE_WIDTH-1:0] table_slope;
  logic [CURVE_WIDTH-1:0] table_curve;
  logic poly_valid;
  // The hidden bit of the sum is always set and is not kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BASE_WIDTH-1:0] poly_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SIDE_WIDTH-1:0] poly_side;
  logic [INTEGER_WIDTH-1:0] sum_integer;
  logic [BASE_WIDTH-2:0] sum_mantissa;
  special_e sum_special;

  sk_exp2_table u_table (
      .index(s1_fixed[FIXED_FRAC_WIDTH-1-:INDEX_WIDTH]),
      .base (table_base),
      .slope(table_slope),
      .curve(table_curve)
  );

  sk_arith_poly #(
      .BASE_WIDTH           (BASE_WIDTH),
      .SLOPE_WIDTH          (SLOPE_WIDTH),
      .CURVE_WIDTH          (CURVE_WIDTH),
      .REMAINDER_WIDTH      (REMAINDER_WIDTH),
      .CURVE_REMAINDER_SHIFT(CURVE_REMAINDER_SHIFT),
      .CURVE_TERM_SHIFT     (CURVE_TERM_SHIFT),
      .POLY_SHIFT           (POLY_SHIFT),
      .CURVE_SUBTRACT       (1'b0),
      .SIDE_WIDTH           (SIDE_WIDTH)
  ) u_poly (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (fixed_valid),
      .in_base     (table_base),
      .in_slope    (table_slope),
      .in_curve    (table_curve),
      .in_remainder(s1_fixed[REMAINDER_WIDTH-1:0]),
      .in_side     ({s1_fixed[FIXED_WIDTH-1-:INTEGER_WIDTH], s1_special}),
      .out_valid   (poly_valid),
      .out_sum     (poly_sum),
      .out_side    (poly_side)
  );

  // Split the sum and side data
  assign sum_mantissa = poly_sum[BASE_WIDTH-2:0];
  assign sum_integer  = poly_side[SIDE_WIDTH-1-:INTEGER_WIDTH];
  assign sum_special  = special_e'(poly_side[$bits(special_e)-1:0]);

  // Round to nearest even and pack
  // The mantissa stays at or below 2 - 2^-22, so rounding never carries, and the
  // integer part is at most 127, so the result never overflows.
  logic [FP32_FRAC_WIDTH-1:0] kept_fraction;
  logic round_up;
  logic [FP32_FRAC_WIDTH-1:0] rounded_fraction;
  logic [EXP_CALC_WIDTH-1:0] result_exp;
  fp32_t result;

  always_comb begin
    kept_fraction = sum_mantissa[BASE_WIDTH-2-:FP32_FRAC_WIDTH];
    round_up = sum_mantissa[ROUND_DROP-1] & ((|sum_mantissa[ROUND_DROP-2:0]) | kept_fraction[0]);
    rounded_fraction = kept_fraction + FP32_FRAC_WIDTH'(round_up);
    result_exp = EXP_CALC_WIDTH'($signed(sum_integer)) + EXP_CALC_WIDTH'(FP32_BIAS);
    case (sum_special)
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

  logic result_load;

  always_ff @(posedge clk) begin
    if (result_load) begin
      out_result <= result;
    end
  end

  sk_arith_valid_pipe #(
      .DEPTH(1)
  ) u_result_valid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(poly_valid),
      .stage_load(result_load),
      .out_valid(out_valid)
  );

endmodule
