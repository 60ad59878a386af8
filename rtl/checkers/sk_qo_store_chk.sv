// Query and accumulator store checker

module sk_qo_store_chk
  import sk_pkg::*;
#(
    parameter int MAX_HEAD_DIM = 256
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   dispatch_valid,
    input logic                   dispatch_ready,
    input logic    [   CTX_W-1:0] dispatch_ctx,
    input sk_job_t                dispatch_job,
    input logic    [CONTEXTS-1:0] dispatch_free,
    input logic    [CONTEXTS-1:0] dispatch_kill,
    input logic    [    JOBS-1:0] dispatch_job_kill,
    input sk_ctx_t                ctx_state         [CONTEXTS],
    input logic                   release_valid,
    input logic    [   CTX_W-1:0] release_ctx,
    input logic                   req_valid,
    input logic                   req_ready,
    input logic    [  ADDR_W-1:0] req_addr,
    input logic    [ BEATS_W-1:0] req_beats,
    input logic                   q_rd_enable,
    input logic    [   CTX_W-1:0] q_rd_ctx,
    input logic    [ SLICE_W-1:0] q_rd_slice,
    input logic                   o_rd_enable,
    input logic    [   CTX_W-1:0] o_rd_ctx,
    input logic                   o_rd_bank,
    input logic                   o_wr_enable,
    input logic    [   CTX_W-1:0] o_wr_ctx,
    input logic                   o_wr_bank,
    input logic                   final_rd_enable,
    input logic    [   CTX_W-1:0] final_rd_ctx,
    input logic                   final_wr_enable,
    input logic                   ml_final_wr_enable,
    input logic    [CONTEXTS-1:0] loading,
    input logic                   rsp_valid,
    input logic                   track_valid
);

  default clocking @(posedge clk);
  endclocking

  // Stay quiet until the first reset
  // A clock rising from X at time 0 is an edge, and the random state before
  // reset would otherwise break the assertions on it.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  default disable iff (!rst_n || !reset_seen);

  // Check handshakes
  sk_handshake_chk #(
      .WIDTH(CTX_W + $bits(sk_job_t))
  ) u_dispatch_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dispatch_valid),
      .ready(dispatch_ready),
      .data ({dispatch_ctx, dispatch_job})
  );

  sk_handshake_chk #(
      .WIDTH(ADDR_W + BEATS_W)
  ) u_request_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(req_valid),
      .ready(req_ready),
      .data ({req_addr, req_beats})
  );

  // Check dispatch and release
  assert_dispatch_free :
  assert property (dispatch_valid |-> dispatch_free[dispatch_ctx])
  else $error("dispatch into a context that is not free");

  // A job can be killed between its grant and its dispatch, so the kill seen at the dispatch must
  // be its own. The table drops the previous job's kill at the grant.
  assert_dispatch_unkilled :
  assert property (dispatch_valid && dispatch_ready && dispatch_kill[dispatch_ctx] |->
      dispatch_job_kill[dispatch_job.job])
  else $error("dispatch while an earlier job's kill is still raised");

  cover_dispatch_killed :
  cover property (dispatch_valid && dispatch_ready && dispatch_kill[dispatch_ctx]);

  logic rows_legal;
  logic head_dim_legal;

  assign rows_legal = dispatch_job.rows != '0 && dispatch_job.rows <= ROWS_W'(MAX_ROWS);
  assign head_dim_legal = head_dim_elems(dispatch_job.head_dim) <= MAX_HEAD_DIM;

  assert_dispatch_rows :
  assert property (dispatch_valid |-> rows_legal && head_dim_legal)
  else $error("dispatched job outside the store's geometry");

  assert_release_held :
  assert property (release_valid |-> ctx_state[release_ctx].valid)
  else $error("release of a context without a job");

  assert_free_idle :
  assert property (dispatch_free != '0 |-> (dispatch_free & loading) == '0)
  else $error("context offered while its query load runs");

  // Check Q reads
  assert_request_size :
  assert property (req_valid |-> req_beats != '0 && req_beats <= BEATS_W'(MAX_BURST_BEATS))
  else $error("query read of an illegal length");

  assert_request_boundary :
  assert property (req_valid |-> 13'(req_addr[11:LINE_SHIFT]) + 13'(req_beats) <= 13'd64)
  else $error("query read crosses 4 KiB");

  assert_request_aligned :
  assert property (req_valid |-> req_addr[LINE_SHIFT-1:0] == '0)
  else $error("query read not line aligned");

  assert_response_expected :
  assert property (rsp_valid |-> track_valid)
  else $error("query response without an outstanding read");

  // The score array treats a killed context as loaded, so that a job whose Q load failed still
  // drains its buffered K tiles. Its scores are dropped downstream, so the data read is harmless.
  assert_q_loaded :
  assert property (q_rd_enable |-> ctx_state[q_rd_ctx].q_ready || ctx_state[q_rd_ctx].kill)
  else $error("query read before the load finished");

  assert_q_slice :
  assert property (q_rd_enable |-> 32'(q_rd_slice) * SLICE_DIMS < MAX_HEAD_DIM)
  else $error("query slice above MAX_HEAD_DIM");

  // Check O bank and context use
  assert_o_banks :
  assert property (o_rd_enable && o_wr_enable && o_rd_ctx == o_wr_ctx |-> o_rd_bank != o_wr_bank)
  else $error("O read and write hit the same bank");

  assert_final_context :
  assert property (final_rd_enable |-> !(o_rd_enable && o_rd_ctx == final_rd_ctx) &&
      !(o_wr_enable && o_wr_ctx == final_rd_ctx))
  else $error("finalize reads a context the value array is using");

  assert_final_read_only :
  assert property (!final_wr_enable && !ml_final_wr_enable)
  else $error("write on a read-only port");

endmodule
