// FP32 maximum

module sk_fp32_max
  import sk_arith_pkg::*;
#(
    localparam int LATENCY = 1
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    input  fp32_t in_a,
    input  fp32_t in_b,
    output logic  out_valid,
    output fp32_t out_result
);

  fp_class_e a_class;
  fp_class_e b_class;
  fp32_t a_value;
  fp32_t b_value;
  logic [FP32_WIDTH-1:0] a_key;
  logic [FP32_WIDTH-1:0] b_key;
  fp32_t result;
  logic [LATENCY-1:0] stage_load;

  // Read subnormals as zero of the same sign
  always_comb begin
    a_class = fp32_class(in_a.exponent, in_a.fraction);
    b_class = fp32_class(in_b.exponent, in_b.fraction);
    a_value = (a_class == CLASS_ZERO) ? fp32_zero(in_a.sign) : in_a;
    b_value = (b_class == CLASS_ZERO) ? fp32_zero(in_b.sign) : in_b;
  end

  // Map sign-magnitude to an unsigned order key
  // Negative values are inverted so that -0 sorts just below +0.
  always_comb begin
    a_key = a_value.sign ? {1'b0, ~a_value[FP32_WIDTH-2:0]} : {1'b1, a_value[FP32_WIDTH-2:0]};
    b_key = b_value.sign ? {1'b0, ~b_value[FP32_WIDTH-2:0]} : {1'b1, b_value[FP32_WIDTH-2:0]};
    if ((a_class == CLASS_NAN) || (b_class == CLASS_NAN)) begin
      result = FP32_QNAN;
    end else begin
      result = (a_key >= b_key) ? a_value : b_value;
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
