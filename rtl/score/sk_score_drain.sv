// Score array drain, scale and masks

module sk_score_drain
  import sk_pkg::*;
  import sk_arith_pkg::fp32_t;
#(
    parameter  int ROWS_PAR    = 8,
    // Cycles from a group's push to its first accumulator being final
    parameter  int DRAIN_DELAY = 14,
    localparam int GroupWidth  = (MAX_ROWS / ROWS_PAR > 1) ? $clog2(MAX_ROWS / ROWS_PAR) : 1,
    localparam int BaseWidth   = TOKEN_W - TILE_TOKEN_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  sk_ctx_t                       ctx_state         [CONTEXTS],
    // Group or job end pushed by the sequencer
    input  logic                          push_valid,
    input  logic                          push_job_end,
    input  logic                          push_tile_start,
    input  logic    [          CTX_W-1:0] push_ctx,
    input  logic    [     GroupWidth-1:0] push_group,
    input  logic    [      BaseWidth-1:0] push_base,
    input  logic    [    TILE_TOKENS-1:0] push_out_of_range,
    input  logic    [ ROWS_PAR*ROW_W-1:0] push_query_token,
    // Slice 0 may overwrite the accumulators only if the pending drain will start
    output logic                          overwrite_ok,
    // Accumulator read, one cycle latency
    output logic                          drain_read,
    output logic    [   TILE_TOKEN_W-1:0] drain_token,
    input  logic    [ROWS_PAR*FP32_W-1:0] drain_data,
    // Score beats
    output logic                          score_valid,
    output logic    [          CTX_W-1:0] score_ctx,
    output logic    [     GroupWidth-1:0] score_group,
    output logic    [   TILE_TOKEN_W-1:0] score_token,
    output logic    [ROWS_PAR*FP32_W-1:0] score_data,
    output logic                          score_job_end,
    output logic                          score_tile_start,
    input  logic                          score_tile_release
);

  localparam int CommandDepth = 4;
  localparam int CommandCountWidth = $clog2(CommandDepth + 1);
  localparam int Credits = 2;
  localparam int CreditWidth = $clog2(Credits + 1);
  localparam int ReadLatency = 1;
  localparam int MulLatency = 2;
  localparam int LimitWidth = TOKEN_W + 2;

  typedef struct packed {
    logic                      job_end;
    logic                      tile_start;
    logic [CTX_W-1:0]          ctx;
    logic [GroupWidth-1:0]     group;
    logic [BaseWidth-1:0]      base;
    logic [TILE_TOKENS-1:0]    out_of_range;
    logic [ROWS_PAR*ROW_W-1:0] query_token;
  } command_t;

  typedef struct packed {
    logic                    job_end;
    logic                    tile_start;
    logic [CTX_W-1:0]        ctx;
    logic [GroupWidth-1:0]   group;
    logic [TILE_TOKEN_W-1:0] token;
  } beat_t;

  command_t push_command;
  // Space is guaranteed by the sequencer, and the product valids match the beat delay
  /* verilator lint_off UNUSEDSIGNAL */
  logic push_ready;
  logic [CommandCountWidth-1:0] command_count;
  logic [ROWS_PAR-1:0] scaled_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  command_t head;
  logic head_valid;
  logic head_pop;
  logic [DRAIN_DELAY-1:0] push_age;
  logic [CommandCountWidth-1:0] eligible;
  logic [CreditWidth-1:0] credits;
  logic [CreditWidth-1:0] pending_starts;
  logic start;
  logic start_group;
  logic busy;
  logic [TILE_TOKEN_W-1:0] token;
  logic token_valid;
  logic token_last;

  // Queue drain commands
  assign push_command = '{
          job_end: push_job_end,
          tile_start: push_tile_start,
          ctx: push_ctx,
          group: push_group,
          base: push_base,
          out_of_range: push_out_of_range,
          query_token: push_query_token
      };

  sk_fifo #(
      .WIDTH($bits(command_t)),
      .DEPTH(CommandDepth)
  ) u_command_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_command),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (command_count)
  );

  // Release commands once their accumulators are final
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_age <= '0;
      eligible <= '0;
    end else begin
      push_age <= DRAIN_DELAY'({push_age, push_valid});
      eligible <= eligible + CommandCountWidth'(push_age[DRAIN_DELAY-1]) -
          CommandCountWidth'(head_pop);
    end
  end

  // Start a drain when the head is eligible and has its credit
  always_comb begin
    start = !busy && eligible != '0 && head_valid &&
        (head.job_end || !head.tile_start || credits != '0);
    start_group = start && !head.job_end;
    head_pop = start;
    overwrite_ok = credits >= pending_starts;
  end

  // Count tile credits towards the softmax
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= CreditWidth'(Credits);
      pending_starts <= '0;
    end else begin
      credits <= credits + CreditWidth'(score_tile_release) -
          CreditWidth'(start_group && head.tile_start);
      pending_starts <= pending_starts + CreditWidth'(push_valid && push_tile_start) -
          CreditWidth'(start_group && head.tile_start);
    end
  end

  // Drain tokens 0 to 15
  assign token_last = token == TILE_TOKEN_W'(TILE_TOKENS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      token <= '0;
      token_valid <= 1'b0;
    end else begin
      if (start_group) begin
        busy <= 1'b1;
        token <= '0;
        token_valid <= 1'b1;
      end else if (token_valid) begin
        token <= token + 1'b1;
        if (token_last) begin
          busy <= 1'b0;
          token_valid <= 1'b0;
        end
      end
    end
  end

  // Latch group fields and job parameters
  // The job-end flag of a latched command is not needed after the start
  /* verilator lint_off UNUSEDSIGNAL */
  command_t current;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TOKEN_W-1:0] qpos0;
  logic [TOKEN_W-1:0] window;
  logic causal;
  fp32_t scale;

  always_ff @(posedge clk) begin
    if (start) begin
      current <= head;
      qpos0   <= ctx_state[head.ctx].job.qpos0;
      window  <= ctx_state[head.ctx].job.window;
      causal  <= ctx_state[head.ctx].job.causal;
      scale   <= fp32_t'(ctx_state[head.ctx].job.score_c);
    end
  end

  // Compute per-row position limits
  // The window test pos + W <= qpos0 + u is kept as pos <= qpos0 + u - W in
  // signed arithmetic, so no position wraps.
  logic [LimitWidth-1:0] causal_limit[ROWS_PAR];
  logic [LimitWidth-1:0] window_limit[ROWS_PAR];

  logic limit_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_load <= 1'b0;
    end else begin
      limit_load <= start;
    end
  end

  for (genvar row = 0; row < ROWS_PAR; row++) begin : g_limit
    always_ff @(posedge clk) begin
      if (limit_load) begin
        causal_limit[row] <= LimitWidth'(qpos0) +
            LimitWidth'(current.query_token[row*ROW_W+:ROW_W]);
        window_limit[row] <= LimitWidth'(qpos0) +
            LimitWidth'(current.query_token[row*ROW_W+:ROW_W]) - LimitWidth'(window);
      end
    end
  end

  // Scale the accumulators
  beat_t beat_d0;
  beat_t beat_d1;
  beat_t beat_out;
  logic valid_d1;
  logic valid_d2;
  logic valid_out;
  fp32_t scaled[ROWS_PAR];

  assign drain_read = token_valid;
  assign drain_token = token;
  assign beat_d0 = '{
          job_end: start && head.job_end,
          tile_start: token_valid && current.tile_start && token == '0,
          ctx: start ? head.ctx : current.ctx,
          group: start ? head.group : current.group,
          token: token
      };

  for (genvar row = 0; row < ROWS_PAR; row++) begin : g_scale
    sk_fp32_mul u_mul (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (valid_d1 && !beat_d1.job_end),
        .in_a      (fp32_t'(drain_data[row*FP32_W+:FP32_W])),
        .in_b      (scale),
        .out_valid (scaled_valid[row]),
        .out_result(scaled[row])
    );
  end

  sk_delay #(
      .WIDTH ($bits(beat_t)),
      .STAGES(ReadLatency)
  ) u_beat_d1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (token_valid || (start && head.job_end)),
      .in_data  (beat_d0),
      .out_valid(valid_d1),
      .out_data (beat_d1)
  );

  sk_delay #(
      .WIDTH ($bits(beat_t)),
      .STAGES(MulLatency)
  ) u_beat_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_d1),
      .in_data  (beat_d1),
      .out_valid(valid_out),
      .out_data (beat_out)
  );

  // Mask per row
  // The masks are formed in the cycle after the read, while current still
  // belongs to this group, and then wait for the product.
  logic [  ROWS_PAR-1:0] masked;
  logic [  ROWS_PAR-1:0] masked_out;
  logic [LimitWidth-1:0] position;

  assign position = LimitWidth'({current.base, beat_d1.token});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_d2 <= 1'b0;
    end else begin
      valid_d2 <= valid_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d1) begin
      for (int row = 0; row < ROWS_PAR; row++) begin
        masked[row] <= current.out_of_range[beat_d1.token] ||
            (causal && position > causal_limit[row]) ||
            (window != '0 && $signed(position) <= $signed(window_limit[row]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d2) begin
      masked_out <= masked;
    end
  end

  // Register the score beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      score_valid <= 1'b0;
    end else begin
      score_valid <= valid_out;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_out) begin
      score_ctx <= beat_out.ctx;
      score_group <= beat_out.group;
      score_token <= beat_out.token;
      score_job_end <= beat_out.job_end;
      score_tile_start <= beat_out.tile_start;
      for (int row = 0; row < ROWS_PAR; row++) begin
        score_data[row*FP32_W+:FP32_W] <= masked_out[row] ? FP32_NEG_INF : scaled[row];
      end
    end
  end

endmodule
