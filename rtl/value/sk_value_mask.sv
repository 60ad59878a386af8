// Value array token masks

module sk_value_mask
  import sk_pkg::*;
#(
    parameter  int ROWS_PAR  = 8,
    localparam int BaseWidth = TOKEN_W - TILE_TOKEN_W
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  sk_ctx_t                            ctx_state   [CONTEXTS],
    // Group start and its tile
    input  logic                               start,
    input  logic    [               CTX_W-1:0] start_ctx,
    input  logic    [           BaseWidth-1:0] tile_base,
    input  logic    [         TILE_TOKENS-1:0] out_of_range,
    input  logic    [      ROWS_PAR*ROW_W-1:0] query_token,
    // Masked tokens per row, from the second cycle after the start
    output logic    [ROWS_PAR*TILE_TOKENS-1:0] masked
);

  // Limits relative to the tile's first token, wide enough never to wrap
  localparam int LimitWidth = TOKEN_W + 3;

  logic signed [ LimitWidth-1:0] causal_limit[ROWS_PAR];
  logic signed [ LimitWidth-1:0] window_limit[ROWS_PAR];
  logic                          causal;
  logic                          windowed;
  logic                          loaded;
  logic        [TILE_TOKENS-1:0] range_mask;

  // Token t is masked when t > qpos0 + u - 16 * base (causal) or when
  // t <= qpos0 + u - W - 16 * base (window)
  // The job fields cross from another unit, so they enter the last adder and
  // the window limit takes qpos0 - W as one term.
  logic signed [ LimitWidth-1:0] causal_base;
  logic signed [ LimitWidth-1:0] window_base;

  assign causal_base = LimitWidth'(ctx_state[start_ctx].job.qpos0);
  assign window_base = LimitWidth'(ctx_state[start_ctx].job.qpos0) -
      LimitWidth'(ctx_state[start_ctx].job.window);

  for (genvar row = 0; row < ROWS_PAR; row++) begin : g_limit
    logic signed [LimitWidth-1:0] row_offset;

    assign row_offset = LimitWidth'(query_token[row*ROW_W+:ROW_W]) -
        LimitWidth'({tile_base, TILE_TOKEN_W'(0)});

    always_ff @(posedge clk) begin
      if (start) begin
        causal_limit[row] <= row_offset + causal_base;
        window_limit[row] <= row_offset + window_base;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded <= 1'b0;
    end else begin
      loaded <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      causal <= ctx_state[start_ctx].job.causal;
      windowed <= ctx_state[start_ctx].job.window != '0;
      range_mask <= out_of_range;
    end
  end

  // Mask each row and token
  always_ff @(posedge clk) begin
    if (loaded) begin
      for (int row = 0; row < ROWS_PAR; row++) begin
        for (int token = 0; token < TILE_TOKENS; token++) begin
          masked[row*TILE_TOKENS+token] <= range_mask[token] ||
              (causal && LimitWidth'(token) > causal_limit[row]) ||
              (windowed && LimitWidth'(token) <= window_limit[row]);
        end
      end
    end
  end

endmodule
