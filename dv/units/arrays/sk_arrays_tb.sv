// Array testbench top

module sk_arrays_tb
  import sk_pkg::*;
#(
    parameter  int LANES        = 512,
    parameter  int MAX_HEAD_DIM = 256,
    localparam int RowsPar      = LANES / 64,
    localparam int GroupWidth   = (MAX_ROWS / RowsPar > 1) ? $clog2(MAX_ROWS / RowsPar) : 1,
    localparam int WordWidth    = RowsPar * 2 * FP32_W,
    localparam int AddressBits  = $clog2(MAX_ROWS / RowsPar * MAX_HEAD_DIM / 2)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // Context broadcast
    input  logic [     $bits(sk_ctx_t)-1:0] ctx0,
    input  logic [     $bits(sk_ctx_t)-1:0] ctx1,
    // K and V element streams
    input  logic                            k_valid,
    output logic                            k_ready,
    input  logic [              DATA_W-1:0] k_data,
    input  logic [$bits(sk_elem_tag_t)-1:0] k_tag,
    input  logic                            k_job_end,
    input  logic                            v_valid,
    output logic                            v_ready,
    input  logic [              DATA_W-1:0] v_data,
    input  logic [$bits(sk_elem_tag_t)-1:0] v_tag,
    input  logic                            v_job_end,
    // Store ports
    output logic                            q_rd_enable,
    output logic [               CTX_W-1:0] q_rd_ctx,
    output logic [               ROW_W-1:0] q_rd_row,
    output logic [             SLICE_W-1:0] q_rd_slice,
    input  logic [              DATA_W-1:0] q_rd_data,
    output logic                            ml_rd_enable,
    output logic [               CTX_W-1:0] ml_rd_ctx,
    output logic [               ROW_W-1:0] ml_rd_row,
    input  logic [              FP32_W-1:0] ml_rd_m,
    input  logic [              FP32_W-1:0] ml_rd_l,
    input  logic                            ml_rd_contributed,
    output logic                            ml_wr_enable,
    output logic [               CTX_W-1:0] ml_wr_ctx,
    output logic [               ROW_W-1:0] ml_wr_row,
    output logic [              FP32_W-1:0] ml_wr_m,
    output logic [              FP32_W-1:0] ml_wr_l,
    output logic                            ml_wr_contributed,
    output logic                            o_rd_enable,
    output logic [               CTX_W-1:0] o_rd_ctx,
    output logic [         AddressBits-1:0] o_rd_addr,
    input  logic [           WordWidth-1:0] o_rd_data,
    output logic                            o_wr_enable,
    output logic [               CTX_W-1:0] o_wr_ctx,
    output logic [         AddressBits-1:0] o_wr_addr,
    output logic [           WordWidth-1:0] o_wr_data,
    // Done towards finalize
    output logic                            done_valid,
    input  logic                            done_ready,
    output logic [               CTX_W-1:0] done_ctx,
    // Internal streams, observed only
    output logic                            score_valid,
    output logic [               CTX_W-1:0] score_ctx,
    output logic [          GroupWidth-1:0] score_group,
    output logic [        TILE_TOKEN_W-1:0] score_token,
    output logic [      RowsPar*FP32_W-1:0] score_data,
    output logic                            score_job_end,
    output logic                            score_tile_start,
    output logic                            score_tile_release,
    output logic                            prow_valid,
    output logic                            prow_ready,
    output logic [               CTX_W-1:0] prow_ctx,
    output logic [               ROW_W-1:0] prow_row,
    output logic [  TILE_TOKENS*FP32_W-1:0] prow_p,
    output logic [              FP32_W-1:0] prow_alpha,
    output logic                            prow_o_zero,
    output logic                            prow_job_end
);

  sk_ctx_if ctx_bus ();
  sk_elem_if elem_k ();
  sk_elem_if elem_v ();
  sk_qrd_if q_port ();
  sk_ml_if ml_port ();
  sk_score_if #(.ROWS_PAR(RowsPar)) score_bus ();
  sk_prow_if prow ();
  sk_orw_if #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .ROWS_PAR(RowsPar)
  ) o_port ();
  sk_done_if done ();

  // Drive the interfaces from the flat ports
  assign ctx_bus.ctx[0] = sk_ctx_t'(ctx0);
  assign ctx_bus.ctx[1] = sk_ctx_t'(ctx1);
  assign ctx_bus.release_valid = 1'b0;
  assign ctx_bus.release_ctx = '0;
  assign ctx_bus.append_busy = '0;
  assign ctx_bus.job_kill = '0;

  assign elem_k.valid = k_valid;
  assign elem_k.data = k_data;
  assign elem_k.tag = sk_elem_tag_t'(k_tag);
  assign elem_k.job_end = k_job_end;
  assign k_ready = elem_k.ready;
  assign elem_v.valid = v_valid;
  assign elem_v.data = v_data;
  assign elem_v.tag = sk_elem_tag_t'(v_tag);
  assign elem_v.job_end = v_job_end;
  assign v_ready = elem_v.ready;

  assign q_rd_enable = q_port.rd_enable;
  assign q_rd_ctx = q_port.rd_ctx;
  assign q_rd_row = q_port.rd_row;
  assign q_rd_slice = q_port.rd_slice;
  assign q_port.rd_data = q_rd_data;

  assign ml_rd_enable = ml_port.rd_enable;
  assign ml_rd_ctx = ml_port.rd_ctx;
  assign ml_rd_row = ml_port.rd_row;
  assign ml_port.rd_m = ml_rd_m;
  assign ml_port.rd_l = ml_rd_l;
  assign ml_port.rd_contributed = ml_rd_contributed;
  assign ml_wr_enable = ml_port.wr_enable;
  assign ml_wr_ctx = ml_port.wr_ctx;
  assign ml_wr_row = ml_port.wr_row;
  assign ml_wr_m = ml_port.wr_m;
  assign ml_wr_l = ml_port.wr_l;
  assign ml_wr_contributed = ml_port.wr_contributed;

  assign o_rd_enable = o_port.rd_enable;
  assign o_rd_ctx = o_port.rd_ctx;
  assign o_rd_addr = o_port.rd_addr;
  assign o_port.rd_data = o_rd_data;
  assign o_wr_enable = o_port.wr_enable;
  assign o_wr_ctx = o_port.wr_ctx;
  assign o_wr_addr = o_port.wr_addr;
  assign o_wr_data = o_port.wr_data;

  assign done_valid = done.valid;
  assign done.ready = done_ready;
  assign done_ctx = done.ctx;

  assign score_valid = score_bus.valid;
  assign score_ctx = score_bus.ctx;
  assign score_group = score_bus.group;
  assign score_token = score_bus.token;
  assign score_data = score_bus.score;
  assign score_job_end = score_bus.job_end;
  assign score_tile_start = score_bus.tile_start;
  assign score_tile_release = score_bus.tile_release;
  assign prow_valid = prow.valid;
  assign prow_ready = prow.ready;
  assign prow_ctx = prow.ctx;
  assign prow_row = prow.row;
  assign prow_p = prow.p;
  assign prow_alpha = prow.alpha;
  assign prow_o_zero = prow.o_zero;
  assign prow_job_end = prow.job_end;

  // Units under test
  sk_score_array #(
      .LANES(LANES),
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_score_array (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_bus.user),
      .k(elem_k.sink),
      .q(q_port.reader),
      .score(score_bus.source)
  );

  sk_softmax #(
      .LANES(LANES)
  ) u_softmax (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_bus.user),
      .score(score_bus.sink),
      .ml(ml_port.user),
      .prow(prow.source)
  );

  sk_value_array #(
      .LANES(LANES),
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_value_array (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_bus.user),
      .v(elem_v.sink),
      .prow(prow.sink),
      .o(o_port.user),
      .done(done.source)
  );

endmodule
