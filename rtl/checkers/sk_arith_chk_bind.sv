// Arithmetic cell checker binds

bind sk_fp32_add sk_fp32_add_chk #(
    .LATENCY(LATENCY)
) u_fp32_add_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_a      (in_a),
    .in_b      (in_b),
    .out_valid (out_valid),
    .out_result(out_result)
);

bind sk_fp32_mul sk_fp32_mul_chk #(
    .LATENCY(LATENCY)
) u_fp32_mul_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_a      (in_a),
    .in_b      (in_b),
    .out_valid (out_valid),
    .out_result(out_result)
);

bind sk_fp32_max sk_fp32_max_chk #(
    .LATENCY(LATENCY)
) u_fp32_max_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_a      (in_a),
    .in_b      (in_b),
    .out_valid (out_valid),
    .out_result(out_result)
);

bind sk_bf16_mul sk_bf16_mul_chk #(
    .LATENCY(LATENCY),
    .A_WIDTH(A_WIDTH)
) u_bf16_mul_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_a      (in_a),
    .in_b      (in_b),
    .out_valid (out_valid),
    .out_result(out_result)
);

bind sk_fp32_add_tree sk_fp32_add_tree_chk #(
    .INPUTS (INPUTS),
    .LATENCY(LATENCY)
) u_fp32_add_tree_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_result(out_result)
);

bind sk_bf16_round sk_bf16_round_chk #(
    .LATENCY  (LATENCY),
    .OUT_WIDTH(OUT_WIDTH)
) u_bf16_round_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_a      (in_a),
    .out_valid (out_valid),
    .out_result(out_result)
);

bind sk_exp2 sk_exp2_chk #(
    .LATENCY(LATENCY)
) u_exp2_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_a      (in_a),
    .out_valid (out_valid),
    .out_result(out_result)
);

bind sk_log2 sk_log2_chk #(
    .LATENCY(LATENCY)
) u_log2_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_a      (in_a),
    .out_valid (out_valid),
    .out_result(out_result)
);

bind sk_recip sk_recip_chk #(
    .LATENCY(LATENCY)
) u_recip_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_a      (in_a),
    .out_valid (out_valid),
    .out_result(out_result)
);

bind sk_fp8_quant sk_fp8_quant_chk #(
    .LATENCY(LATENCY)
) u_fp8_quant_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_value (in_value),
    .in_scale (in_scale),
    .out_valid(out_valid),
    .out_code (out_code)
);

bind sk_fp8_to_bf16 sk_fp8_to_bf16_chk u_fp8_to_bf16_chk (
    .in_code   (in_code),
    .out_result(out_result)
);
