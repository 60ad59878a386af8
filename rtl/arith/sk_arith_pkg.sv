// Arithmetic formats

package sk_arith_pkg;

  // Each cell uses only some of these constants.
  /* verilator lint_off UNUSEDPARAM */

  // FP32 fields
  localparam int FP32_WIDTH = 32;
  localparam int FP32_EXP_WIDTH = 8;
  localparam int FP32_FRAC_WIDTH = 23;
  localparam int FP32_SIG_WIDTH = FP32_FRAC_WIDTH + 1;
  localparam int FP32_BIAS = 127;
  localparam logic [FP32_EXP_WIDTH-1:0] FP32_EXP_MAX = '1;

  // BF16 and P16 fields
  localparam int BF16_WIDTH = 16;
  localparam int BF16_FRAC_WIDTH = 7;
  localparam int BF16_SIG_WIDTH = BF16_FRAC_WIDTH + 1;
  localparam int P16_FRAC_WIDTH = 15;
  localparam int P16_SIG_WIDTH = P16_FRAC_WIDTH + 1;

  // FP8 E4M3 fields
  localparam int E4M3_WIDTH = 8;
  localparam int E4M3_EXP_WIDTH = 4;
  localparam int E4M3_FRAC_WIDTH = 3;
  localparam int E4M3_BIAS = 7;

  typedef struct packed {
    logic                       sign;
    logic [FP32_EXP_WIDTH-1:0]  exponent;
    logic [FP32_FRAC_WIDTH-1:0] fraction;
  } fp32_t;

  typedef struct packed {
    logic                       sign;
    logic [FP32_EXP_WIDTH-1:0]  exponent;
    logic [BF16_FRAC_WIDTH-1:0] fraction;
  } bf16_t;

  typedef struct packed {
    logic                       sign;
    logic [E4M3_EXP_WIDTH-1:0]  exponent;
    logic [E4M3_FRAC_WIDTH-1:0] fraction;
  } e4m3_t;

  // Canonical encodings
  localparam fp32_t FP32_QNAN = 32'h7FC0_0000;
  localparam fp32_t FP32_ONE = 32'h3F80_0000;
  localparam bf16_t BF16_QNAN = 16'h7FC0;
  localparam e4m3_t E4M3_NAN = 8'h7F;
  localparam logic [E4M3_WIDTH-2:0] E4M3_MAX_MAGNITUDE = 7'h7E;

  /* verilator lint_on UNUSEDPARAM */

  // Operand classes, subnormals read as zero
  typedef enum logic [1:0] {
    CLASS_ZERO,
    CLASS_NORMAL,
    CLASS_INF,
    CLASS_NAN
  } fp_class_e;

  function automatic fp_class_e fp32_class(logic [FP32_EXP_WIDTH-1:0] exponent,
                                           logic [FP32_FRAC_WIDTH-1:0] fraction);
    if (exponent == '0) return CLASS_ZERO;
    if (exponent != FP32_EXP_MAX) return CLASS_NORMAL;
    return (fraction == '0) ? CLASS_INF : CLASS_NAN;
  endfunction

  function automatic fp_class_e bf16_class(logic [FP32_EXP_WIDTH-1:0] exponent,
                                           logic [BF16_FRAC_WIDTH-1:0] fraction);
    if (exponent == '0) return CLASS_ZERO;
    if (exponent != FP32_EXP_MAX) return CLASS_NORMAL;
    return (fraction == '0) ? CLASS_INF : CLASS_NAN;
  endfunction

  function automatic fp32_t fp32_zero(logic sign);
    return {sign, {(FP32_WIDTH - 1) {1'b0}}};
  endfunction

  function automatic fp32_t fp32_inf(logic sign);
    return {sign, FP32_EXP_MAX, {FP32_FRAC_WIDTH{1'b0}}};
  endfunction

endpackage
