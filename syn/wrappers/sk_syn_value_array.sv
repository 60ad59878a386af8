// Value array synthesis wrapper

module sk_syn_value_array
  import sk_pkg::*;
#(
    parameter int LANES = 512,
    parameter int MAX_HEAD_DIM = 256,
    localparam int RowsPar = LANES / 64,
    localparam int OWordWidth = RowsPar * 2 * FP32_W,
    localparam int OAddressWidth = $clog2(MAX_ROWS / RowsPar * MAX_HEAD_DIM / 2)
) (
    input logic clk,
    input logic rst_n,

    // Context state
    input sk_ctx_t ctx_ctx[CONTEXTS],

    // V elements
    input logic v_valid,
    input logic [DATA_W-1:0] v_data,
    input sk_elem_tag_t v_tag,
    input logic v_job_end,
    output logic v_ready,

    // P rows
    input logic prow_valid,
    input logic [CTX_W-1:0] prow_ctx,
    input logic [ROW_W-1:0] prow_row,
    input logic [TILE_TOKENS*FP32_W-1:0] prow_p,
    input logic [FP32_W-1:0] prow_alpha,
    input logic prow_o_zero,
    input logic prow_job_end,
    output logic prow_ready,

    // Accumulator port
    output logic o_rd_enable,
    output logic [CTX_W-1:0] o_rd_ctx,
    output logic [OAddressWidth-1:0] o_rd_addr,
    input logic [OWordWidth-1:0] o_rd_data,
    output logic o_wr_enable,
    output logic [CTX_W-1:0] o_wr_ctx,
    output logic [OAddressWidth-1:0] o_wr_addr,
    output logic [OWordWidth-1:0] o_wr_data,

    // Tile completion
    output logic done_valid,
    output logic [CTX_W-1:0] done_ctx,
    input logic done_ready
);

  // Unit interfaces
  sk_ctx_if ctx_if ();
  sk_elem_if v_if ();
  sk_prow_if prow_if ();
  sk_orw_if #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .ROWS_PAR(RowsPar)
  ) o_if ();
  sk_done_if done_if ();

  // Connect context state
  assign ctx_if.ctx = ctx_ctx;

  // Connect V elements
  assign v_if.valid = v_valid;
  assign v_if.data = v_data;
  assign v_if.tag = v_tag;
  assign v_if.job_end = v_job_end;
  assign v_ready = v_if.ready;

  // Connect P rows
  assign prow_if.valid = prow_valid;
  assign prow_if.ctx = prow_ctx;
  assign prow_if.row = prow_row;
  assign prow_if.p = prow_p;
  assign prow_if.alpha = prow_alpha;
  assign prow_if.o_zero = prow_o_zero;
  assign prow_if.job_end = prow_job_end;
  assign prow_ready = prow_if.ready;

  // Connect accumulator port
  assign o_rd_enable = o_if.rd_enable;
  assign o_rd_ctx = o_if.rd_ctx;
  assign o_rd_addr = o_if.rd_addr;
  assign o_if.rd_data = o_rd_data;
  assign o_wr_enable = o_if.wr_enable;
  assign o_wr_ctx = o_if.wr_ctx;
  assign o_wr_addr = o_if.wr_addr;
  assign o_wr_data = o_if.wr_data;

  // Connect tile completion
  assign done_valid = done_if.valid;
  assign done_ctx = done_if.ctx;
  assign done_if.ready = done_ready;

  // Instantiate the unit
  sk_value_array #(
      .LANES(LANES),
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_value_array (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_if.user),
      .v(v_if.sink),
      .prow(prow_if.sink),
      .o(o_if.user),
      .done(done_if.source)
  );

endmodule
