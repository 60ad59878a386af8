// FP32 reciprocal

module sk_recip
  import sk_arith_pkg::*;
#(
    localparam int LATENCY = 8
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    input  fp32_t in_a,
    output logic  out_valid,
    output fp32_t out_result
);

  localparam int INDEX_WIDTH = 7;
  localparam int SEED_WIDTH = 10;

  // First Newton step
  localparam int PRODUCT0_WIDTH = FP32_SIG_WIDTH + SEED_WIDTH;
  localparam int ERROR0_SHIFT = 13;
  localparam int ERROR0_WIDTH = 14;
  localparam int CORRECTION0_WIDTH = SEED_WIDTH + ERROR0_WIDTH;
  localparam int CORRECTION0_SHIFT = 14;
  localparam int ESTIMATE1_WIDTH = 16;

  // Second Newton step
  localparam int PRODUCT1_WIDTH = FP32_SIG_WIDTH + ESTIMATE1_WIDTH;
  localparam int ERROR1_SHIFT = 9;
  localparam int ERROR1_WIDTH = 17;
  localparam int CORRECTION1_WIDTH = ESTIMATE1_WIDTH + ERROR1_WIDTH;
  localparam int CORRECTION1_SHIFT = 18;
  localparam int ESTIMATE2_WIDTH = 28;

  localparam int ROUND_DROP = ESTIMATE2_WIDTH - FP32_SIG_WIDTH;
  localparam int EXP_CALC_WIDTH = FP32_EXP_WIDTH + 2;

  // Result exponents are these constants minus the input exponent
  localparam int POWER_EXP_BASE = 2 * FP32_BIAS;
  localparam int GENERAL_EXP_BASE = 2 * FP32_BIAS - 1;

  logic [LATENCY-1:0] stage_load;

  typedef enum logic [2:0] {
    SPECIAL_NONE,
    SPECIAL_POWER,
    SPECIAL_ZERO,
    SPECIAL_INF,
    SPECIAL_NAN
  } special_e;

  // Classify and look up the seed
  fp_class_e in_class;
  special_e in_special;
  logic [SEED_WIDTH-1:0] table_seed;

  always_comb begin
    in_class = fp32_class(in_a.exponent, in_a.fraction);
    case (in_class)
      CLASS_NAN: in_special = SPECIAL_NAN;
      CLASS_INF: in_special = SPECIAL_ZERO;
      CLASS_ZERO: in_special = SPECIAL_INF;
      default: in_special = (in_a.fraction == '0) ? SPECIAL_POWER : SPECIAL_NONE;
    endcase
  end

  sk_recip_table u_table (
      .index(in_a.fraction[FP32_FRAC_WIDTH-1-:INDEX_WIDTH]),
      .seed (table_seed)
  );

  // Carry sign, exponent and class beside the Newton steps
  logic [LATENCY-2:0] side_sign;
  logic [LATENCY-2:0][FP32_EXP_WIDTH-1:0] side_exp;
  special_e [LATENCY-2:0] side_special;

  always_ff @(posedge clk) begin
    if (stage_load[0]) begin
      side_sign[0]    <= in_a.sign;
      side_exp[0]     <= in_a.exponent;
      side_special[0] <= in_special;
    end
    for (int stage = 1; stage < LATENCY - 1; stage++) begin
      if (stage_load[stage]) begin
        side_sign[stage]    <= side_sign[stage-1];
        side_exp[stage]     <= side_exp[stage-1];
        side_special[stage] <= side_special[stage-1];
      end
    end
  end

  logic [FP32_SIG_WIDTH-1:0] s1_sig;
  logic [SEED_WIDTH-1:0] s1_seed;

  always_ff @(posedge clk) begin
    if (stage_load[0]) begin
      s1_sig  <= {1'b1, in_a.fraction};
      s1_seed <= table_seed;
    end
  end

  // Products are truncated, so their low bits are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT0_WIDTH-1:0] product0;
  logic [CORRECTION0_WIDTH-1:0] correction0;
  logic [PRODUCT1_WIDTH-1:0] product1;
  logic [CORRECTION1_WIDTH-1:0] correction1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Form the first error term from the complemented product
  // The product stays below one, so its complement is one minus the
  // product minus one LSB and never goes negative.
  logic [FP32_SIG_WIDTH-1:0] s2_sig;
  logic [SEED_WIDTH-1:0] s2_seed;
  logic [ERROR0_WIDTH-1:0] s2_error;

  assign product0 = s1_sig * s1_seed;

  always_ff @(posedge clk) begin
    if (stage_load[1]) begin
      s2_sig   <= s1_sig;
      s2_seed  <= s1_seed;
      s2_error <= ~product0[ERROR0_SHIFT+:ERROR0_WIDTH];
    end
  end

  logic [FP32_SIG_WIDTH-1:0] s3_sig;
  logic [SEED_WIDTH-1:0] s3_seed;
  logic [CORRECTION0_WIDTH-CORRECTION0_SHIFT-1:0] s3_correction;

  assign correction0 = s2_seed * s2_error;

  always_ff @(posedge clk) begin
    if (stage_load[2]) begin
      s3_sig        <= s2_sig;
      s3_seed       <= s2_seed;
      s3_correction <= correction0[CORRECTION0_WIDTH-1:CORRECTION0_SHIFT];
    end
  end

  logic [ FP32_SIG_WIDTH-1:0] s4_sig;
  logic [ESTIMATE1_WIDTH-1:0] s4_estimate;

  always_ff @(posedge clk) begin
    if (stage_load[3]) begin
      s4_sig <= s3_sig;
      s4_estimate <= {s3_seed, {(ESTIMATE1_WIDTH - SEED_WIDTH) {1'b0}}} +
          ESTIMATE1_WIDTH'(s3_correction);
    end
  end

  // Repeat the Newton step on the refined estimate
  logic [ESTIMATE1_WIDTH-1:0] s5_estimate;
  logic [ERROR1_WIDTH-1:0] s5_error;

  assign product1 = s4_sig * s4_estimate;

  always_ff @(posedge clk) begin
    if (stage_load[4]) begin
      s5_estimate <= s4_estimate;
      s5_error    <= ~product1[ERROR1_SHIFT+:ERROR1_WIDTH];
    end
  end

  logic [ESTIMATE1_WIDTH-1:0] s6_estimate;
  logic [CORRECTION1_WIDTH-CORRECTION1_SHIFT-1:0] s6_correction;

  assign correction1 = s5_estimate * s5_error;

  always_ff @(posedge clk) begin
    if (stage_load[5]) begin
      s6_estimate   <= s5_estimate;
      s6_correction <= correction1[CORRECTION1_WIDTH-1:CORRECTION1_SHIFT];
    end
  end

  // The estimate lies in [0.5, 1), so its top bit is always set and is not kept
  logic [ESTIMATE2_WIDTH-2:0] s7_estimate;

  always_ff @(posedge clk) begin
    if (stage_load[6]) begin
      s7_estimate <= (ESTIMATE2_WIDTH - 1)'({s6_estimate, {(ESTIMATE2_WIDTH - ESTIMATE1_WIDTH) {1'b0}}} +
                                            ESTIMATE2_WIDTH'(s6_correction));
    end
  end

  // Round to nearest even and pack
  // The estimate stays below 2^28 - 8, so rounding never carries.
  logic sign;
  logic [FP32_EXP_WIDTH-1:0] in_exp;
  logic [FP32_FRAC_WIDTH-1:0] kept_fraction;
  logic round_up;
  logic [FP32_FRAC_WIDTH-1:0] rounded_fraction;
  logic [EXP_CALC_WIDTH-1:0] power_exp;
  logic [EXP_CALC_WIDTH-1:0] result_exp;
  fp32_t result;

  always_comb begin
    sign = side_sign[LATENCY-2];
    in_exp = side_exp[LATENCY-2];
    kept_fraction = s7_estimate[ESTIMATE2_WIDTH-2-:FP32_FRAC_WIDTH];
    round_up = s7_estimate[ROUND_DROP-1] & ((|s7_estimate[ROUND_DROP-2:0]) | kept_fraction[0]);
    rounded_fraction = kept_fraction + FP32_FRAC_WIDTH'(round_up);
    power_exp = EXP_CALC_WIDTH'(POWER_EXP_BASE) - EXP_CALC_WIDTH'(in_exp);
    result_exp = EXP_CALC_WIDTH'(GENERAL_EXP_BASE) - EXP_CALC_WIDTH'(in_exp);
    case (side_special[LATENCY-2])
      SPECIAL_NAN:  result = FP32_QNAN;
      SPECIAL_INF:  result = fp32_inf(sign);
      SPECIAL_ZERO: result = fp32_zero(sign);
      SPECIAL_POWER: begin
        if ($signed(power_exp) <= 0) begin
          result = fp32_zero(sign);
        end else begin
          result = {sign, power_exp[FP32_EXP_WIDTH-1:0], {FP32_FRAC_WIDTH{1'b0}}};
        end
      end
      default: begin
        if ($signed(result_exp) <= 0) begin
          result = fp32_zero(sign);
        end else begin
          result = {sign, result_exp[FP32_EXP_WIDTH-1:0], rounded_fraction};
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (stage_load[7]) begin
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
