// Score tile credit proof harness

module sk_score_drain_formal
  import sk_pkg::*;
#(
    parameter  int ROWS_PAR    = 8,
    // Short drain delay, because the credits do not depend on it
    parameter  int DRAIN_DELAY = 2,
    localparam int GroupWidth  = (MAX_ROWS / ROWS_PAR > 1) ? $clog2(MAX_ROWS / ROWS_PAR) : 1,
    localparam int BaseWidth   = TOKEN_W - TILE_TOKEN_W
) (
    input logic                          clk,
    input logic                          rst_n,
    input sk_ctx_t                       ctx_state         [CONTEXTS],
    input logic                          push_valid,
    input logic                          push_job_end,
    input logic                          push_tile_start,
    input logic    [          CTX_W-1:0] push_ctx,
    input logic    [     GroupWidth-1:0] push_group,
    input logic    [      BaseWidth-1:0] push_base,
    input logic    [    TILE_TOKENS-1:0] push_out_of_range,
    input logic    [ ROWS_PAR*ROW_W-1:0] push_query_token,
    input logic    [ROWS_PAR*FP32_W-1:0] drain_data,
    input logic                          score_tile_release
);

  logic                       overwrite_ok;
  logic [   TILE_TOKEN_W-1:0] drain_token;
  logic                       score_valid;
  logic [          CTX_W-1:0] score_ctx;
  logic [     GroupWidth-1:0] score_group;
  logic [   TILE_TOKEN_W-1:0] score_token;
  logic [ROWS_PAR*FP32_W-1:0] score_data;
  logic                       score_job_end;
  logic                       score_tile_start;

  // Start in reset
  /* verilator lint_off PROCASSINIT */
  logic                       first_cycle = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  sk_score_drain #(
      .ROWS_PAR   (ROWS_PAR),
      .DRAIN_DELAY(DRAIN_DELAY)
  ) u_drain (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctx_state         (ctx_state),
      .push_valid        (push_valid),
      .push_job_end      (push_job_end),
      .push_tile_start   (push_tile_start),
      .push_ctx          (push_ctx),
      .push_group        (push_group),
      .push_base         (push_base),
      .push_out_of_range (push_out_of_range),
      .push_query_token  (push_query_token),
      .overwrite_ok      (overwrite_ok),
      .drain_token       (drain_token),
      .drain_data        (drain_data),
      .score_valid       (score_valid),
      .score_ctx         (score_ctx),
      .score_group       (score_group),
      .score_token       (score_token),
      .score_data        (score_data),
      .score_job_end     (score_job_end),
      .score_tile_start  (score_tile_start),
      .score_tile_release(score_tile_release)
  );

endmodule

bind sk_score_drain sk_score_drain_prop_chk #(
    .CREDITS      (Credits),
    .CREDIT_WIDTH (CreditWidth),
    .COMMAND_DEPTH(CommandDepth)
) u_prop_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .push_valid     (push_valid),
    .push_ready     (push_ready),
    .push_job_end   (push_job_end),
    .push_tile_start(push_tile_start),
    .start_group    (start_group),
    .head_tile_start(head.tile_start),
    .credits        (credits),
    .pending_starts (pending_starts),
    .overwrite_ok   (overwrite_ok),
    .tile_release   (score_tile_release)
);
