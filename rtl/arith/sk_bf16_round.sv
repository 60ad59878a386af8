// FP32 to BF16 rounding

module sk_bf16_round
  import sk_arith_pkg::*;
#(
    // A 32-bit result is a P16 value in an FP32 word
    parameter  int OUT_WIDTH = BF16_WIDTH,
    localparam int LATENCY   = 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  fp32_t                 in_a,
    output logic                  out_valid,
    output logic  [OUT_WIDTH-1:0] out_result
);

  localparam int KEPT_WIDTH = (OUT_WIDTH == FP32_WIDTH) ? P16_FRAC_WIDTH : BF16_FRAC_WIDTH;
  localparam int DROP_WIDTH = FP32_FRAC_WIDTH - KEPT_WIDTH;
  localparam int FIELD_WIDTH = FP32_EXP_WIDTH + KEPT_WIDTH;
  localparam int PAD_WIDTH = OUT_WIDTH - 1 - FIELD_WIDTH;

  if ((OUT_WIDTH != BF16_WIDTH) && (OUT_WIDTH != FP32_WIDTH)) begin : g_width_check
    $error("sk_bf16_round OUT_WIDTH must be 16 or 32");
  end

  fp_class_e a_class;
  logic guard_bit;
  logic sticky_bit;
  logic round_up;
  logic [FIELD_WIDTH-1:0] rounded_field;
  logic [FIELD_WIDTH-1:0] field;
  logic [OUT_WIDTH-1:0] result;
  logic [LATENCY-1:0] stage_load;

  // Round on the joined exponent and fraction so a carry bumps the exponent
  // A carry out of exponent 254 lands on the infinity encoding.
  always_comb begin
    a_class = fp32_class(in_a.exponent, in_a.fraction);
    guard_bit = in_a.fraction[DROP_WIDTH-1];
    sticky_bit = |in_a.fraction[DROP_WIDTH-2:0];
    round_up = guard_bit & (sticky_bit | in_a.fraction[DROP_WIDTH]);
    rounded_field = {in_a.exponent, in_a.fraction[FP32_FRAC_WIDTH-1:DROP_WIDTH]} +
        FIELD_WIDTH'(round_up);
    case (a_class)
      CLASS_ZERO: field = '0;
      CLASS_INF: field = {FP32_EXP_MAX, {KEPT_WIDTH{1'b0}}};
      default: field = rounded_field;
    endcase
  end

  // Pack, with the quiet NaN of the output format
  always_comb begin
    result = OUT_WIDTH'({in_a.sign, field}) << PAD_WIDTH;
    if (a_class == CLASS_NAN) begin
      result = (OUT_WIDTH == FP32_WIDTH) ? OUT_WIDTH'(FP32_QNAN) : OUT_WIDTH'(BF16_QNAN);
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
