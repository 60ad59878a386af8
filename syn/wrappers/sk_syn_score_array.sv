// Score array synthesis wrapper

module sk_syn_score_array
  import sk_pkg::*;
#(
    parameter int LANES = 512,
    parameter int MAX_HEAD_DIM = 256,
    localparam int RowsPar = LANES / 64,
    localparam int GroupWidth = $clog2(MAX_ROWS / RowsPar) > 0 ? $clog2(MAX_ROWS / RowsPar) : 1
) (
    input logic clk,
    input logic rst_n,

    // Context state
    input sk_ctx_t ctx_ctx[CONTEXTS],

    // K elements
    input logic k_valid,
    input logic [DATA_W-1:0] k_data,
    input sk_elem_tag_t k_tag,
    input logic k_job_end,
    output logic k_ready,

    // Q port
    output logic q_rd_enable,
    output logic [CTX_W-1:0] q_rd_ctx,
    output logic [ROW_W-1:0] q_rd_row,
    output logic [SLICE_W-1:0] q_rd_slice,
    input logic [DATA_W-1:0] q_rd_data,

    // Scores
    output logic score_valid,
    output logic [CTX_W-1:0] score_ctx,
    output logic [GroupWidth-1:0] score_group,
    output logic [TILE_TOKEN_W-1:0] score_token,
    output logic [RowsPar*FP32_W-1:0] score_score,
    output logic score_job_end,
    output logic score_tile_start,
    input logic score_tile_release
);

  // Unit interfaces
  sk_ctx_if ctx_if ();
  sk_elem_if k_if ();
  sk_qrd_if q_if ();
  sk_score_if #(.ROWS_PAR(RowsPar)) score_if ();

  // Connect context state
  assign ctx_if.ctx = ctx_ctx;

  // Connect K elements
  assign k_if.valid = k_valid;
  assign k_if.data = k_data;
  assign k_if.tag = k_tag;
  assign k_if.job_end = k_job_end;
  assign k_ready = k_if.ready;

  // Connect Q port
  assign q_rd_enable = q_if.rd_enable;
  assign q_rd_ctx = q_if.rd_ctx;
  assign q_rd_row = q_if.rd_row;
  assign q_rd_slice = q_if.rd_slice;
  assign q_if.rd_data = q_rd_data;

  // Connect scores
  assign score_valid = score_if.valid;
  assign score_ctx = score_if.ctx;
  assign score_group = score_if.group;
  assign score_token = score_if.token;
  assign score_score = score_if.score;
  assign score_job_end = score_if.job_end;
  assign score_tile_start = score_if.tile_start;
  assign score_if.tile_release = score_tile_release;

  // Instantiate the unit
  sk_score_array #(
      .LANES(LANES),
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_score_array (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_if.user),
      .k(k_if.sink),
      .q(q_if.reader),
      .score(score_if.source)
  );

endmodule
