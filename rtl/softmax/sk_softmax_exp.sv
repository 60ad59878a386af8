// Softmax exponentials for P and alpha

module sk_softmax_exp
  import sk_pkg::*;
  import sk_arith_pkg::fp32_t;
#(
    parameter  int ROWS_PAR   = 8,
    localparam int ExpLanes   = (ROWS_PAR > 1) ? ROWS_PAR / 2 : 1,
    localparam int Chunks     = TILE_TOKENS / ExpLanes,
    localparam int ChunkWidth = $clog2(Chunks)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Chunk issue
    input  logic                        issue_valid,
    input  logic                        issue_job_end,
    input  logic  [          CTX_W-1:0] issue_ctx,
    input  logic  [          ROW_W-1:0] issue_row,
    input  logic  [     ChunkWidth-1:0] issue_chunk,
    input  logic                        issue_first_chunk,
    input  logic                        issue_last_chunk,
    input  fp32_t                       issue_m_new,
    input  fp32_t                       issue_m_old,
    input  logic                        issue_contributed,
    // Sigma of the chunk, three cycles after the issue
    input  logic  [ExpLanes*FP32_W-1:0] sigma,
    // P of the chunk and the row's alpha
    output logic                        out_valid,
    output logic                        out_job_end,
    output logic  [          CTX_W-1:0] out_ctx,
    output logic  [          ROW_W-1:0] out_row,
    output logic  [     ChunkWidth-1:0] out_chunk,
    output logic                        out_last_chunk,
    output fp32_t                       out_m_new,
    output logic                        out_contributed,
    output logic  [ExpLanes*FP32_W-1:0] out_p,
    output fp32_t                       out_alpha
);

  localparam int SigmaLatency = 3;
  localparam int IssueLatency = 1;
  localparam int AddLatency = 2;
  localparam int Exp2Latency = 6;
  localparam int RoundLatency = 1;
  localparam int AlphaLatency = AddLatency + Exp2Latency;
  localparam int PLatency = AddLatency + Exp2Latency + RoundLatency;

  typedef struct packed {
    logic                  job_end;
    logic [CTX_W-1:0]      ctx;
    logic [ROW_W-1:0]      row;
    logic [ChunkWidth-1:0] chunk;
    logic                  first_chunk;
    logic                  last_chunk;
    fp32_t                 m_new;
    fp32_t                 m_old;
    logic                  contributed;
  } chunk_t;

  chunk_t issue_chunk_info;
  chunk_t issued_info;
  chunk_t sigma_info;
  // The first-chunk flag and old maximum are used before the exponent only
  /* verilator lint_off UNUSEDSIGNAL */
  chunk_t p_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   issued_valid;
  logic   sigma_valid;
  logic   p_valid;
  fp32_t  negated_max;

  assign issue_chunk_info = '{
          job_end: issue_job_end,
          ctx: issue_ctx,
          row: issue_row,
          chunk: issue_chunk,
          first_chunk: issue_first_chunk,
          last_chunk: issue_last_chunk,
          m_new: issue_m_new,
          m_old: issue_m_old,
          contributed: issue_contributed
      };

  // Register the issue
  // This stage loads in every cycle, because the issue valid is decided too
  // late in the cycle to drive the load enables of the whole chunk record.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_valid <= 1'b0;
    end else begin
      issued_valid <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    issued_info <= issue_chunk_info;
  end

  // Align with the sigma read
  sk_delay #(
      .WIDTH ($bits(chunk_t)),
      .STAGES(SigmaLatency - IssueLatency)
  ) u_sigma_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issued_valid),
      .in_data  (issued_info),
      .out_valid(sigma_valid),
      .out_data (sigma_info)
  );

  // Carry the chunk to the P output
  sk_delay #(
      .WIDTH ($bits(chunk_t)),
      .STAGES(PLatency)
  ) u_p_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sigma_valid),
      .in_data  (sigma_info),
      .out_valid(p_valid),
      .out_data (p_info)
  );

  assign negated_max = {!sigma_info.m_new.sign, sigma_info.m_new[FP32_W-2:0]};

  // Compute p = p16(exp2(sigma - m_new)), +0 where masked
  logic [ExpLanes-1:0] masked;
  logic [ExpLanes-1:0] masked_out;
  // The lane valids match the chunk delay, which is the one read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ExpLanes-1:0] diff_valid;
  logic [ExpLanes-1:0] exp_valid;
  logic [ExpLanes-1:0] round_valid;
  logic masked_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < ExpLanes; lane++) begin : g_lane
    fp32_t lane_sigma;
    fp32_t diff;
    fp32_t power;
    fp32_t rounded;

    assign lane_sigma   = fp32_t'(sigma[lane*FP32_W+:FP32_W]);
    assign masked[lane] = lane_sigma == fp32_t'(FP32_NEG_INF);

    sk_fp32_add u_sub (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (sigma_valid && !sigma_info.job_end),
        .in_a      (lane_sigma),
        .in_b      (negated_max),
        .out_valid (diff_valid[lane]),
        .out_result(diff)
    );

    sk_exp2 u_exp2 (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (diff_valid[lane]),
        .in_a      (diff),
        .out_valid (exp_valid[lane]),
        .out_result(power)
    );

    sk_bf16_round #(
        .OUT_WIDTH(FP32_W)
    ) u_round (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (exp_valid[lane]),
        .in_a      (power),
        .out_valid (round_valid[lane]),
        .out_result(rounded)
    );

    assign out_p[lane*FP32_W+:FP32_W] = masked_out[lane] ? '0 : rounded;
  end

  sk_delay #(
      .WIDTH (ExpLanes),
      .STAGES(PLatency)
  ) u_masked_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sigma_valid),
      .in_data  (masked),
      .out_valid(masked_valid),
      .out_data (masked_out)
  );

  // Compute alpha = exp2(m_old - m_new), +0 before the first contribution
  fp32_t alpha_diff;
  fp32_t alpha_power;
  logic  alpha_diff_valid;
  logic  alpha_valid;
  logic  alpha_contributed;
  // The flag rides beside the exp2 valid, which is the one read
  /* verilator lint_off UNUSEDSIGNAL */
  logic  alpha_flag_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_fp32_add u_alpha_sub (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (sigma_valid && sigma_info.first_chunk && !sigma_info.job_end),
      .in_a      (sigma_info.m_old),
      .in_b      (negated_max),
      .out_valid (alpha_diff_valid),
      .out_result(alpha_diff)
  );

  sk_exp2 u_alpha_exp2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (alpha_diff_valid),
      .in_a      (alpha_diff),
      .out_valid (alpha_valid),
      .out_result(alpha_power)
  );

  sk_delay #(
      .WIDTH (1),
      .STAGES(AlphaLatency)
  ) u_alpha_flag (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sigma_valid && sigma_info.first_chunk),
      .in_data  (sigma_info.contributed),
      .out_valid(alpha_flag_valid),
      .out_data (alpha_contributed)
  );

  // Hold the row's alpha until its last chunk leaves
  always_ff @(posedge clk) begin
    if (alpha_valid) begin
      out_alpha <= alpha_contributed ? alpha_power : '0;
    end
  end

  // Forward the chunk
  assign out_valid = p_valid;
  assign out_job_end = p_info.job_end;
  assign out_ctx = p_info.ctx;
  assign out_row = p_info.row;
  assign out_chunk = p_info.chunk;
  assign out_last_chunk = p_info.last_chunk;
  assign out_m_new = p_info.m_new;
  assign out_contributed = p_info.contributed;

endmodule
