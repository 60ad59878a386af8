// Query and accumulator store

module sk_qo_store
  import sk_pkg::*;
#(
    parameter int LANES = 512,
    parameter int MAX_HEAD_DIM = 256
) (
    input logic               clk,
    input logic               rst_n,
          sk_dispatch_if.sink dispatch,
          sk_ctx_if.store     ctx,
          sk_rd_if.client     q_rd,
          sk_qrd_if.store     q,
          sk_ml_if.store      ml,
          sk_ml_if.store      ml_final,
          sk_orw_if.store     o,
          sk_orw_if.store     o_final,
          sk_event_if.source  ev
);

  if (LANES != 64 && LANES != 128 && LANES != 256 && LANES != 512) begin : g_lanes_check
    $error("sk_qo_store LANES must be 64, 128, 256 or 512");
  end
  if (MAX_HEAD_DIM != 64 && MAX_HEAD_DIM != 128 && MAX_HEAD_DIM != 256) begin : g_dim_check
    $error("sk_qo_store MAX_HEAD_DIM must be 64, 128 or 256");
  end

  logic                   accept;
  logic    [CONTEXTS-1:0] held;
  logic    [CONTEXTS-1:0] held_next;
  logic    [CONTEXTS-1:0] loading;
  logic    [CONTEXTS-1:0] loaded;
  logic    [CONTEXTS-1:0] kill;
  logic    [CONTEXTS-1:0] killed;
  sk_job_t                job         [CONTEXTS];
  logic                   error_valid;
  logic    [   CTX_W-1:0] error_ctx;

  assign accept = dispatch.valid && dispatch.ready;

  // Accept dispatch, which targets only free contexts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispatch.ready <= 1'b0;
    end else begin
      dispatch.ready <= 1'b1;
    end
  end

  // Track context ownership
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    logic accept_here;
    logic release_here;

    assign accept_here  = accept && dispatch.ctx == CTX_W'(c);
    assign release_here = ctx.release_valid && ctx.release_ctx == CTX_W'(c);
    assign held_next[c] = accept_here || (held[c] && !release_here);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held[c] <= 1'b0;
        kill[c] <= 1'b0;
        dispatch.free[c] <= 1'b0;
      end else begin
        held[c] <= held_next[c];
        kill[c] <= held[c] && held_next[c] && dispatch.kill[c];
        dispatch.free[c] <= !held_next[c] && !(loading[c] || accept_here) && !ctx.append_busy[c];
      end
    end

    always_ff @(posedge clk) begin
      if (accept_here) begin
        job[c] <= dispatch.job;
      end
    end

    // Keep a killed job's load stopped after its context is released
    // A release alone does not stop the load, because a job with an empty range can be released
    // before its query reads have all been issued, and it must still read every Q line. A kill
    // that comes after such a release still stops it, and no other job can take the context
    // while the load runs.
    always_ff @(posedge clk) begin
      if (!rst_n || accept_here) begin
        killed[c] <= 1'b0;
      end else if (kill[c] || (dispatch.kill[c] && loading[c])) begin
        killed[c] <= 1'b1;
      end
    end

    assign ctx.ctx[c].valid = held[c];
    assign ctx.ctx[c].q_ready = held[c] && loaded[c];
    assign ctx.ctx[c].kill = kill[c];
    assign ctx.ctx[c].job = job[c];
  end

  // Pass killed jobs on to finalize
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx.job_kill <= '0;
    end else begin
      ctx.job_kill <= dispatch.job_kill;
    end
  end

  // Load and hold Q
  sk_qo_store_q #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_q (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(accept),
      .start_ctx  (dispatch.ctx),
      .job        (job),
      .stop       (kill | killed),
      .q_rd       (q_rd),
      .q          (q),
      .loading    (loading),
      .loaded     (loaded),
      .error_valid(error_valid),
      .error_ctx  (error_ctx)
  );

  // Keep running max and sum
  sk_qo_store_ml u_ml (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_valid(accept),
      .clear_ctx  (dispatch.ctx),
      .ml         (ml),
      .ml_final   (ml_final)
  );

  // Keep O accumulators
  sk_qo_store_o #(
      .LANES       (LANES),
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_o (
      .clk    (clk),
      .rst_n  (rst_n),
      .o      (o),
      .o_final(o_final)
  );

  // Report Q load errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev.valid <= 1'b0;
    end else begin
      ev.valid <= error_valid;
    end
  end

  // Name the context, so that the job table can tell a late error from one of a later job
  always_ff @(posedge clk) begin
    if (error_valid) begin
      ev.job  <= job[error_ctx].job;
      ev.data <= 64'(error_ctx);
    end
  end

  assign ev.kind   = EV_ERROR;
  assign ev.status = ST_BUS;

endmodule
