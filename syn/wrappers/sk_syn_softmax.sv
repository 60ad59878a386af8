// Online softmax synthesis wrapper

module sk_syn_softmax
  import sk_pkg::*;
#(
    parameter int LANES = 512,
    localparam int RowsPar = LANES / 64,
    localparam int GroupWidth = $clog2(MAX_ROWS / RowsPar) > 0 ? $clog2(MAX_ROWS / RowsPar) : 1
) (
    input logic clk,
    input logic rst_n,

    // Context state
    input sk_ctx_t ctx_ctx[CONTEXTS],

    // Scores
    input logic score_valid,
    input logic [CTX_W-1:0] score_ctx,
    input logic [GroupWidth-1:0] score_group,
    input logic [TILE_TOKEN_W-1:0] score_token,
    input logic [RowsPar*FP32_W-1:0] score_score,
    input logic score_job_end,
    input logic score_tile_start,
    output logic score_tile_release,

    // Running max and sum
    output logic ml_rd_enable,
    output logic [CTX_W-1:0] ml_rd_ctx,
    output logic [ROW_W-1:0] ml_rd_row,
    input logic [FP32_W-1:0] ml_rd_m,
    input logic [FP32_W-1:0] ml_rd_l,
    input logic ml_rd_contributed,
    output logic ml_wr_enable,
    output logic [CTX_W-1:0] ml_wr_ctx,
    output logic [ROW_W-1:0] ml_wr_row,
    output logic [FP32_W-1:0] ml_wr_m,
    output logic [FP32_W-1:0] ml_wr_l,
    output logic ml_wr_contributed,

    // P rows
    output logic prow_valid,
    output logic [CTX_W-1:0] prow_ctx,
    output logic [ROW_W-1:0] prow_row,
    output logic [TILE_TOKENS*FP32_W-1:0] prow_p,
    output logic [FP32_W-1:0] prow_alpha,
    output logic prow_o_zero,
    output logic prow_job_end,
    input logic prow_ready
);

  // Unit interfaces
  sk_ctx_if ctx_if ();
  sk_score_if #(.ROWS_PAR(RowsPar)) score_if ();
  sk_ml_if ml_if ();
  sk_prow_if prow_if ();

  // Connect context state
  assign ctx_if.ctx = ctx_ctx;

  // Connect scores
  assign score_if.valid = score_valid;
  assign score_if.ctx = score_ctx;
  assign score_if.group = score_group;
  assign score_if.token = score_token;
  assign score_if.score = score_score;
  assign score_if.job_end = score_job_end;
  assign score_if.tile_start = score_tile_start;
  assign score_tile_release = score_if.tile_release;

  // Connect running max and sum
  assign ml_rd_enable = ml_if.rd_enable;
  assign ml_rd_ctx = ml_if.rd_ctx;
  assign ml_rd_row = ml_if.rd_row;
  assign ml_if.rd_m = ml_rd_m;
  assign ml_if.rd_l = ml_rd_l;
  assign ml_if.rd_contributed = ml_rd_contributed;
  assign ml_wr_enable = ml_if.wr_enable;
  assign ml_wr_ctx = ml_if.wr_ctx;
  assign ml_wr_row = ml_if.wr_row;
  assign ml_wr_m = ml_if.wr_m;
  assign ml_wr_l = ml_if.wr_l;
  assign ml_wr_contributed = ml_if.wr_contributed;

  // Connect P rows
  assign prow_valid = prow_if.valid;
  assign prow_ctx = prow_if.ctx;
  assign prow_row = prow_if.row;
  assign prow_p = prow_if.p;
  assign prow_alpha = prow_if.alpha;
  assign prow_o_zero = prow_if.o_zero;
  assign prow_job_end = prow_if.job_end;
  assign prow_if.ready = prow_ready;

  // Instantiate the unit
  sk_softmax #(
      .LANES(LANES)
  ) u_softmax (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_if.user),
      .score(score_if.sink),
      .ml(ml_if.user),
      .prow(prow_if.source)
  );

endmodule
