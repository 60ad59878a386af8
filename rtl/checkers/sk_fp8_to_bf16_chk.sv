// FP8 to BF16 checker

module sk_fp8_to_bf16_chk
  import sk_arith_pkg::*;
(
    // Operands are watched whole, only some fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input e4m3_t in_code,
    /* verilator lint_on UNUSEDSIGNAL */
    input bf16_t out_result
);

  // Every code maps to a BF16 normal, zero or the canonical NaN
  always_comb begin
    a_no_subnormal : assert final ((out_result.exponent != '0) || (out_result.fraction == '0));
    a_canonical_nan :
    assert final ((out_result.exponent != FP32_EXP_MAX) || (out_result == BF16_QNAN));
    a_sign : assert final ((out_result == BF16_QNAN) || (out_result.sign == in_code.sign));
  end

endmodule
