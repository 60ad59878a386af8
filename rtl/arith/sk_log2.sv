// Base-2 logarithm

module sk_log2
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

  localparam int INTEGER_WIDTH = 7;
  localparam int INDEX_WIDTH = 7;
  localparam int REMAINDER_WIDTH = FP32_FRAC_WIDTH - INDEX_WIDTH;

  // Table and polynomial widths
  localparam int OFFSET_WIDTH = 30;
  localparam int SLOPE_WIDTH = 22;
  localparam int CURVE_WIDTH = 13;
  localparam int CURVE_REMAINDER_SHIFT = 4;
  localparam int CURVE_TERM_SHIFT = 11;
  localparam int POLY_SHIFT = 14;

  // Fixed-point result: 7 integer and 30 fraction bits
  localparam int FIXED_WIDTH = INTEGER_WIDTH + OFFSET_WIDTH;
  localparam int LZC_WIDTH = $clog2(FIXED_WIDTH + 1);
  localparam int ROUND_DROP = FIXED_WIDTH - FP32_SIG_WIDTH;

  // Result exponent when the leading one is the top fixed-point bit
  localparam logic [FP32_EXP_WIDTH-1:0] TOP_EXP = FP32_EXP_WIDTH'(FP32_BIAS + INTEGER_WIDTH - 1);

  typedef enum logic [1:0] {
    SPECIAL_NONE,
    SPECIAL_NEG_INF,
    SPECIAL_INF,
    SPECIAL_NAN
  } special_e;

  localparam int SIDE_WIDTH = INTEGER_WIDTH + $bits(special_e);
  logic [1:0] stage_load;

  // Classify and look up the table
  fp_class_e in_class;
  special_e in_special;
  logic [OFFSET_WIDTH-1:0] table_offset;
  logic [SLOPE_WIDTH-1:0] table_slope;
  logic [CURVE_WIDTH-1:0] table_curve;

  always_comb begin
    in_class = fp32_class(in_a.exponent, in_a.fraction);
    if ((in_class == CLASS_NAN) || (in_a.sign && (in_class != CLASS_ZERO))) begin
      in_special = SPECIAL_NAN;
    end else if (in_class == CLASS_ZERO) begin
      in_special = SPECIAL_NEG_INF;
    end else if (in_class == CLASS_INF) begin
      in_special = SPECIAL_INF;
    end else if (in_a.exponent < FP32_EXP_WIDTH'(FP32_BIAS)) begin
      in_special = SPECIAL_NAN;
    end else begin
      in_special = SPECIAL_NONE;
    end
  end

  sk_log2_table u_table (
      .index (in_a.fraction[FP32_FRAC_WIDTH-1-:INDEX_WIDTH]),
      .offset(table_offset),
      .slope (table_slope),
      .curve (table_curve)
  );

  // Evaluate the polynomial below the integer part
  logic poly_valid;
  logic [OFFSET_WIDTH-1:0] poly_sum;
  logic [SIDE_WIDTH-1:0] poly_side;
  logic [FIXED_WIDTH-1:0] s4_fixed;
  special_e s4_special;

  sk_arith_poly #(
      .BASE_WIDTH           (OFFSET_WIDTH),
      .SLOPE_WIDTH          (SLOPE_WIDTH),
      .CURVE_WIDTH          (CURVE_WIDTH),
      .REMAINDER_WIDTH      (REMAINDER_WIDTH),
      .CURVE_REMAINDER_SHIFT(CURVE_REMAINDER_SHIFT),
      .CURVE_TERM_SHIFT     (CURVE_TERM_SHIFT),
      .POLY_SHIFT           (POLY_SHIFT),
      .CURVE_SUBTRACT       (1'b1),
      .SIDE_WIDTH           (SIDE_WIDTH)
  ) u_poly (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_base     (table_offset),
      .in_slope    (table_slope),
      .in_curve    (table_curve),
      .in_remainder(in_a.fraction[REMAINDER_WIDTH-1:0]),
      .in_side     ({INTEGER_WIDTH'(in_a.exponent - FP32_EXP_WIDTH'(FP32_BIAS)), in_special}),
      .out_valid   (poly_valid),
      .out_sum     (poly_sum),
      .out_side    (poly_side)
  );

  assign s4_fixed   = {poly_side[SIDE_WIDTH-1-:INTEGER_WIDTH], poly_sum};
  assign s4_special = special_e'(poly_side[$bits(special_e)-1:0]);

  // Normalize
  logic [LZC_WIDTH-1:0] leading_zeros;
  logic [FIXED_WIDTH-1:0] s5_normalized;
  logic [FP32_EXP_WIDTH-1:0] s5_exp;
  logic s5_zero;
  special_e s5_special;

  sk_arith_lzc #(
      .WIDTH(FIXED_WIDTH)
  ) u_lzc (
      .value(s4_fixed),
      .count(leading_zeros)
  );

  always_ff @(posedge clk) begin
    if (stage_load[0]) begin
      s5_normalized <= s4_fixed << leading_zeros;
      s5_exp        <= TOP_EXP - FP32_EXP_WIDTH'(leading_zeros);
      s5_zero       <= s4_fixed == '0;
      s5_special    <= s4_special;
    end
  end

  // Round to nearest even and pack
  logic [FP32_SIG_WIDTH-1:0] kept_sig;
  logic round_up;
  logic [FP32_SIG_WIDTH:0] rounded_sig;
  logic [FP32_EXP_WIDTH-1:0] result_exp;
  fp32_t result;

  always_comb begin
    kept_sig = s5_normalized[FIXED_WIDTH-1-:FP32_SIG_WIDTH];
    round_up = s5_normalized[ROUND_DROP-1] & ((|s5_normalized[ROUND_DROP-2:0]) | kept_sig[0]);
    rounded_sig = {1'b0, kept_sig} + (FP32_SIG_WIDTH + 1)'(round_up);
    result_exp = s5_exp + FP32_EXP_WIDTH'(rounded_sig[FP32_SIG_WIDTH]);
    case (s5_special)
      SPECIAL_NAN: result = FP32_QNAN;
      SPECIAL_INF: result = fp32_inf(1'b0);
      SPECIAL_NEG_INF: result = fp32_inf(1'b1);
      default: begin
        if (s5_zero) begin
          result = fp32_zero(1'b0);
        end else begin
          result = {1'b0, result_exp, rounded_sig[FP32_FRAC_WIDTH-1:0]};
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (stage_load[1]) begin
      out_result <= result;
    end
  end

  sk_arith_valid_pipe #(
      .DEPTH(2)
  ) u_valid_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(poly_valid),
      .stage_load(stage_load),
      .out_valid(out_valid)
  );

endmodule
