sk_arith_pkg.sv
sk_arith_lzc.sv
sk_arith_valid_pipe.sv
sk_arith_poly.sv
sk_exp2_table.sv
sk_log2_table.sv
sk_recip_table.sv
sk_fp32_add.sv
sk_fp32_mul.sv
sk_fp32_max.sv
sk_bf16_mul.sv
sk_fp32_add_tree.sv
sk_bf16_round.sv
sk_exp2.sv
sk_log2.sv
sk_recip.sv
sk_fp8_to_bf16.sv
sk_fp8_quant.sv
