// Table polynomial stages

module sk_arith_poly #(
    parameter  int BASE_WIDTH            = 27,
    parameter  int SLOPE_WIDTH           = 23,
    parameter  int CURVE_WIDTH           = 13,
    parameter  int REMAINDER_WIDTH       = 16,
    parameter  int CURVE_REMAINDER_SHIFT = 5,
    parameter  int CURVE_TERM_SHIFT      = 10,
    parameter  int POLY_SHIFT            = 19,
    // Subtract the curve term from the slope instead of adding it
    parameter  bit CURVE_SUBTRACT        = 1'b0,
    parameter  int SIDE_WIDTH            = 1,
    localparam int LATENCY               = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic [     BASE_WIDTH-1:0] in_base,
    input  logic [    SLOPE_WIDTH-1:0] in_slope,
    input  logic [    CURVE_WIDTH-1:0] in_curve,
    input  logic [REMAINDER_WIDTH-1:0] in_remainder,
    input  logic [     SIDE_WIDTH-1:0] in_side,
    output logic                       out_valid,
    output logic [     BASE_WIDTH-1:0] out_sum,
    output logic [     SIDE_WIDTH-1:0] out_side
);

  localparam int CURVE_REMAINDER_WIDTH = REMAINDER_WIDTH - CURVE_REMAINDER_SHIFT;
  localparam int CURVE_TERM_WIDTH = CURVE_WIDTH + CURVE_REMAINDER_WIDTH;
  localparam int PRODUCT_WIDTH = REMAINDER_WIDTH + SLOPE_WIDTH;
  localparam int POLY_WIDTH = PRODUCT_WIDTH - POLY_SHIFT;

  logic [LATENCY-1:0] stage_load;

  // Products are truncated, so their low bits are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CURVE_TERM_WIDTH-1:0] curve_product;
  logic [PRODUCT_WIDTH-1:0] poly_product;
  /* verilator lint_on UNUSEDSIGNAL */

  // Form the curve term
  logic [REMAINDER_WIDTH-1:0] s1_remainder;
  logic [BASE_WIDTH-1:0] s1_base;
  logic [SLOPE_WIDTH-1:0] s1_slope;
  logic [CURVE_TERM_WIDTH-CURVE_TERM_SHIFT-1:0] s1_curve_term;
  logic [SIDE_WIDTH-1:0] s1_side;

  assign curve_product = in_curve * in_remainder[REMAINDER_WIDTH-1:CURVE_REMAINDER_SHIFT];

  always_ff @(posedge clk) begin
    if (stage_load[0]) begin
      s1_remainder  <= in_remainder;
      s1_base       <= in_base;
      s1_slope      <= in_slope;
      s1_curve_term <= curve_product[CURVE_TERM_WIDTH-1:CURVE_TERM_SHIFT];
      s1_side       <= in_side;
    end
  end

  // Correct the slope
  logic [REMAINDER_WIDTH-1:0] s2_remainder;
  logic [BASE_WIDTH-1:0] s2_base;
  logic [SLOPE_WIDTH-1:0] s2_slope;
  logic [SIDE_WIDTH-1:0] s2_side;

  always_ff @(posedge clk) begin
    if (stage_load[1]) begin
      s2_remainder <= s1_remainder;
      s2_base <= s1_base;
      s2_slope     <= CURVE_SUBTRACT ? s1_slope - SLOPE_WIDTH'(s1_curve_term) :
          s1_slope + SLOPE_WIDTH'(s1_curve_term);
      s2_side <= s1_side;
    end
  end

  // Multiply by the remainder
  logic [BASE_WIDTH-1:0] s3_base;
  logic [POLY_WIDTH-1:0] s3_poly;
  logic [SIDE_WIDTH-1:0] s3_side;

  assign poly_product = s2_remainder * s2_slope;

  always_ff @(posedge clk) begin
    if (stage_load[2]) begin
      s3_base <= s2_base;
      s3_poly <= poly_product[PRODUCT_WIDTH-1:POLY_SHIFT];
      s3_side <= s2_side;
    end
  end

  // Add the table base
  always_ff @(posedge clk) begin
    if (stage_load[3]) begin
      out_sum  <= s3_base + BASE_WIDTH'(s3_poly);
      out_side <= s3_side;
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
