// Base-2 logarithm

module sk_log2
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

  localparam int INTEGER_WIDTH = 7;
  localparam int INDEX_WIDTH = 7;
  localparam int REMAINDER_WIDTH = FP32_FRAC_WIDTH - INDEX_WIDTH;

  // Table and polynomial widths
  localparam int OFFSET_WIDTH = 30;
  localparam int SLOPE_WIDTH = 22;
  localparam int CURVE_WIDTH = 13;
  localparam int CURVE_REMAINDER_SHIFT = 4;
  localparam int CURVE_REMAINDER_WIDTH = REMAINDER_WIDTH - CURVE_REMAINDER_SHIFT;
  localparam int CURVE_TERM_WIDTH = CURVE_WIDTH + CURVE_REMAINDER_WIDTH;
  localparam int CURVE_TERM_SHIFT = 11;
  localparam int PRODUCT_WIDTH = SLOPE_WIDTH + REMAINDER_WIDTH;
  localparam int POLY_SHIFT = 14;
  localparam int POLY_WIDTH = PRODUCT_WIDTH - POLY_SHIFT;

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

  // Classify, look up the table and form the curve term
  fp_class_e in_class;
  special_e in_special;
  logic [OFFSET_WIDTH-1:0] table_offset;
  logic [SLOPE_WIDTH-1:0] table_slope;
  logic [CURVE_WIDTH-1:0] table_curve;

  // Products are truncated, so their low bits are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CURVE_TERM_WIDTH-1:0] curve_product;
  logic [PRODUCT_WIDTH-1:0] poly_product;
  /* verilator lint_on UNUSEDSIGNAL */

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

  assign curve_product = table_curve * in_a.fraction[REMAINDER_WIDTH-1:CURVE_REMAINDER_SHIFT];

  logic [INTEGER_WIDTH-1:0] s1_integer;
  logic [REMAINDER_WIDTH-1:0] s1_remainder;
  logic [OFFSET_WIDTH-1:0] s1_offset;
  logic [SLOPE_WIDTH-1:0] s1_slope;
  logic [CURVE_TERM_WIDTH-CURVE_TERM_SHIFT-1:0] s1_curve_term;
  special_e s1_special;

  always_ff @(posedge clk) begin
    s1_integer    <= INTEGER_WIDTH'(in_a.exponent - FP32_EXP_WIDTH'(FP32_BIAS));
    s1_remainder  <= in_a.fraction[REMAINDER_WIDTH-1:0];
    s1_offset     <= table_offset;
    s1_slope      <= table_slope;
    s1_curve_term <= curve_product[CURVE_TERM_WIDTH-1:CURVE_TERM_SHIFT];
    s1_special    <= in_special;
  end

  // Subtract the curve term from the slope
  logic [INTEGER_WIDTH-1:0] s2_integer;
  logic [REMAINDER_WIDTH-1:0] s2_remainder;
  logic [OFFSET_WIDTH-1:0] s2_offset;
  logic [SLOPE_WIDTH-1:0] s2_slope;
  special_e s2_special;

  always_ff @(posedge clk) begin
    s2_integer   <= s1_integer;
    s2_remainder <= s1_remainder;
    s2_offset    <= s1_offset;
    s2_slope     <= s1_slope - SLOPE_WIDTH'(s1_curve_term);
    s2_special   <= s1_special;
  end

  // Multiply by the remainder
  logic [INTEGER_WIDTH-1:0] s3_integer;
  logic [OFFSET_WIDTH-1:0] s3_offset;
  logic [POLY_WIDTH-1:0] s3_poly;
  special_e s3_special;

  assign poly_product = s2_slope * s2_remainder;

  always_ff @(posedge clk) begin
    s3_integer <= s2_integer;
    s3_offset  <= s2_offset;
    s3_poly    <= poly_product[PRODUCT_WIDTH-1:POLY_SHIFT];
    s3_special <= s2_special;
  end

  // Add the table offset below the integer part
  logic [FIXED_WIDTH-1:0] s4_fixed;
  special_e s4_special;

  always_ff @(posedge clk) begin
    s4_fixed   <= {s3_integer, s3_offset + OFFSET_WIDTH'(s3_poly)};
    s4_special <= s3_special;
  end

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
    s5_normalized <= s4_fixed << leading_zeros;
    s5_exp        <= TOP_EXP - FP32_EXP_WIDTH'(leading_zeros);
    s5_zero       <= s4_fixed == '0;
    s5_special    <= s4_special;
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
