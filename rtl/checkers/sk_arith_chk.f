sk_arith_reset_chk.sv
sk_fp32_add_chk.sv
sk_fp32_mul_chk.sv
sk_fp32_max_chk.sv
sk_bf16_mul_chk.sv
sk_fp32_add_tree_chk.sv
sk_bf16_round_chk.sv
sk_exp2_chk.sv
sk_log2_chk.sv
sk_recip_chk.sv
sk_fp8_quant_chk.sv
sk_fp8_to_bf16_chk.sv
sk_arith_chk_bind.sv
