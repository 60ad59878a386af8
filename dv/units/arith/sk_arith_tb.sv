// Arithmetic cell testbench

module sk_arith_tb
  import sk_arith_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic add_in_valid,
    input fp32_t add_in_a,
    input fp32_t add_in_b,
    output logic add_out_valid,
    output fp32_t add_out_result,
    input logic mul_in_valid,
    input fp32_t mul_in_a,
    input fp32_t mul_in_b,
    output logic mul_out_valid,
    output fp32_t mul_out_result,
    input logic max_in_valid,
    input fp32_t max_in_a,
    input fp32_t max_in_b,
    output logic max_out_valid,
    output fp32_t max_out_result,
    input logic bf16_mul_in_valid,
    input bf16_t bf16_mul_in_a,
    input bf16_t bf16_mul_in_b,
    output logic bf16_mul_out_valid,
    output fp32_t bf16_mul_out_result,
    input logic p16_mul_in_valid,
    input fp32_t p16_mul_in_a,
    input bf16_t p16_mul_in_b,
    output logic p16_mul_out_valid,
    output fp32_t p16_mul_out_result,
    input logic bf16_round_in_valid,
    input fp32_t bf16_round_in_a,
    output logic bf16_round_out_valid,
    output bf16_t bf16_round_out_result,
    input logic p16_round_in_valid,
    input fp32_t p16_round_in_a,
    output logic p16_round_out_valid,
    output fp32_t p16_round_out_result,
    input logic exp2_in_valid,
    input fp32_t exp2_in_a,
    output logic exp2_out_valid,
    output fp32_t exp2_out_result,
    input logic log2_in_valid,
    input fp32_t log2_in_a,
    output logic log2_out_valid,
    output fp32_t log2_out_result,
    input logic recip_in_valid,
    input fp32_t recip_in_a,
    output logic recip_out_valid,
    output fp32_t recip_out_result,
    input logic quant_in_valid,
    input bf16_t quant_in_value,
    input fp32_t quant_in_scale,
    output logic quant_out_valid,
    output e4m3_t quant_out_code,
    input logic tree2_in_valid,
    input fp32_t [1:0] tree2_in_data,
    output logic tree2_out_valid,
    output fp32_t tree2_out_result,
    input logic tree16_in_valid,
    input fp32_t [15:0] tree16_in_data,
    output logic tree16_out_valid,
    output fp32_t tree16_out_result,
    input logic tree32_in_valid,
    input fp32_t [31:0] tree32_in_data,
    output logic tree32_out_valid,
    output fp32_t tree32_out_result,
    input e4m3_t fp8_in_code,
    output bf16_t fp8_out_result
);

  sk_fp32_add u_add (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(add_in_valid),
      .in_a(add_in_a),
      .in_b(add_in_b),
      .out_valid(add_out_valid),
      .out_result(add_out_result)
  );

  sk_fp32_mul u_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mul_in_valid),
      .in_a(mul_in_a),
      .in_b(mul_in_b),
      .out_valid(mul_out_valid),
      .out_result(mul_out_result)
  );

  sk_fp32_max u_max (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(max_in_valid),
      .in_a(max_in_a),
      .in_b(max_in_b),
      .out_valid(max_out_valid),
      .out_result(max_out_result)
  );

  sk_bf16_mul u_bf16_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(bf16_mul_in_valid),
      .in_a(bf16_mul_in_a),
      .in_b(bf16_mul_in_b),
      .out_valid(bf16_mul_out_valid),
      .out_result(bf16_mul_out_result)
  );

  sk_bf16_mul #(
      .A_WIDTH(FP32_WIDTH)
  ) u_p16_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(p16_mul_in_valid),
      .in_a(p16_mul_in_a),
      .in_b(p16_mul_in_b),
      .out_valid(p16_mul_out_valid),
      .out_result(p16_mul_out_result)
  );

  sk_bf16_round u_bf16_round (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(bf16_round_in_valid),
      .in_a(bf16_round_in_a),
      .out_valid(bf16_round_out_valid),
      .out_result(bf16_round_out_result)
  );

  sk_bf16_round #(
      .OUT_WIDTH(FP32_WIDTH)
  ) u_p16_round (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(p16_round_in_valid),
      .in_a(p16_round_in_a),
      .out_valid(p16_round_out_valid),
      .out_result(p16_round_out_result)
  );

  sk_exp2 u_exp2 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(exp2_in_valid),
      .in_a(exp2_in_a),
      .out_valid(exp2_out_valid),
      .out_result(exp2_out_result)
  );

  sk_log2 u_log2 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(log2_in_valid),
      .in_a(log2_in_a),
      .out_valid(log2_out_valid),
      .out_result(log2_out_result)
  );

  sk_recip u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(recip_in_valid),
      .in_a(recip_in_a),
      .out_valid(recip_out_valid),
      .out_result(recip_out_result)
  );

  sk_fp8_quant u_quant (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(quant_in_valid),
      .in_value(quant_in_value),
      .in_scale(quant_in_scale),
      .out_valid(quant_out_valid),
      .out_code(quant_out_code)
  );

  sk_fp32_add_tree #(
      .INPUTS(2)
  ) u_tree2 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tree2_in_valid),
      .in_data(tree2_in_data),
      .out_valid(tree2_out_valid),
      .out_result(tree2_out_result)
  );

  sk_fp32_add_tree #(
      .INPUTS(16)
  ) u_tree16 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tree16_in_valid),
      .in_data(tree16_in_data),
      .out_valid(tree16_out_valid),
      .out_result(tree16_out_result)
  );

  sk_fp32_add_tree #(
      .INPUTS(32)
  ) u_tree32 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tree32_in_valid),
      .in_data(tree32_in_data),
      .out_valid(tree32_out_valid),
      .out_result(tree32_out_result)
  );

  sk_fp8_to_bf16 u_fp8 (
      .in_code(fp8_in_code),
      .out_result(fp8_out_result)
  );

endmodule
