// Page decoder test harness

module sk_page_decoder_tb
  import sk_pkg::*;
#(
    parameter int MAX_HEAD_DIM = 256,
    parameter int PLANE = 0
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [        CONTEXTS-1:0] ctx_valid,
    input  logic [        CONTEXTS-1:0] ctx_kill,
    input  logic [  CONTEXTS*JOB_W-1:0] ctx_job,
    input  logic [CONTEXTS*TOKEN_W-1:0] ctx_start,
    input  logic [CONTEXTS*TOKEN_W-1:0] ctx_end,
    input  logic [CONTEXTS*TOKEN_W-1:0] ctx_qpos0,
    input  logic [      CONTEXTS*5-1:0] ctx_new_rows,
    input  logic [      CONTEXTS*2-1:0] ctx_head_dim,
    input  logic [      CONTEXTS*2-1:0] ctx_page,
    input  logic [        CONTEXTS-1:0] ctx_fp8,
    input  logic                        beat_valid,
    output logic                        beat_ready,
    input  logic [          DATA_W-1:0] beat_data,
    input  logic [           CTX_W-1:0] beat_ctx,
    input  logic [                 1:0] beat_format,
    input  logic [         BLOCK_W-1:0] beat_block,
    input  logic [                 6:0] beat_token_lo,
    input  logic [                 6:0] beat_token_hi,
    input  logic [         LINES_W-1:0] beat_lines,
    input  logic                        beat_sop,
    input  logic                        beat_eop,
    input  logic                        beat_job_end,
    input  logic [        CONTEXTS-1:0] fwd_ready,
    input  logic                        fwd_wr_enable,
    input  logic [           CTX_W-1:0] fwd_wr_ctx,
    input  logic [    TILE_TOKEN_W-1:0] fwd_wr_row,
    input  logic [         SLICE_W-1:0] fwd_wr_slice,
    input  logic [          DATA_W-1:0] fwd_wr_data,
    output logic                        fwd_rd_enable,
    output logic [           CTX_W-1:0] fwd_rd_ctx,
    output logic                        elem_valid,
    input  logic                        elem_ready,
    output logic [          DATA_W-1:0] elem_data,
    output logic [           CTX_W-1:0] elem_ctx,
    output logic [         TOKEN_W-1:0] elem_pos,
    output logic [    TILE_TOKEN_W-1:0] elem_token,
    output logic [         SLICE_W-1:0] elem_slice,
    output logic                        elem_out_of_range,
    output logic                        elem_job_end,
    output logic                        ev_valid,
    output logic [           JOB_W-1:0] ev_job,
    output logic [                 2:0] ev_kind,
    output logic [                 7:0] ev_status
);

  localparam int FwdWords = CONTEXTS * TILE_TOKENS * (1 << SLICE_W);

  sk_ctx_if ctx_bus ();
  sk_beat_if beat_bus ();
  sk_fwd_if fwd_bus ();
  sk_elem_if elem_bus ();
  sk_event_if ev_bus ();

  // Context snapshots
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    sk_job_t job;

    always_comb begin
      job = '0;
      job.job = ctx_job[c*JOB_W+:JOB_W];
      job.token_start = ctx_start[c*TOKEN_W+:TOKEN_W];
      job.token_end = ctx_end[c*TOKEN_W+:TOKEN_W];
      job.qpos0 = ctx_qpos0[c*TOKEN_W+:TOKEN_W];
      job.new_rows = ctx_new_rows[c*5+:5];
      job.head_dim = sk_head_dim_e'(ctx_head_dim[c*2+:2]);
      job.page = sk_page_e'(ctx_page[c*2+:2]);
      job.fp8 = ctx_fp8[c];
    end

    assign ctx_bus.ctx[c].valid = ctx_valid[c];
    assign ctx_bus.ctx[c].q_ready = ctx_valid[c];
    assign ctx_bus.ctx[c].kill = ctx_kill[c];
    assign ctx_bus.ctx[c].job = job;
  end

  assign ctx_bus.release_valid = 1'b0;
  assign ctx_bus.release_ctx = '0;
  assign ctx_bus.append_busy = '0;

  // Plane beats
  assign beat_bus.valid = beat_valid;
  assign beat_bus.data = beat_data;
  assign beat_bus.plane = '{
          ctx: beat_ctx,
          format: sk_format_e'(beat_format),
          block: beat_block,
          token_lo: beat_token_lo,
          token_hi: beat_token_hi,
          lines: beat_lines
      };
  assign beat_bus.sop = beat_sop;
  assign beat_bus.eop = beat_eop;
  assign beat_bus.job_end = beat_job_end;
  assign beat_ready = beat_bus.ready;

  // Forward buffer model, one-cycle read latency
  logic [DATA_W-1:0] fwd_storage[FwdWords];

  always_ff @(posedge clk) begin
    if (fwd_wr_enable) begin
      fwd_storage[{fwd_wr_ctx, fwd_wr_row, fwd_wr_slice}] <= fwd_wr_data;
    end
    if (fwd_bus.rd_enable) begin
      fwd_bus.rd_data <= fwd_storage[{fwd_bus.rd_ctx, fwd_bus.rd_row, fwd_bus.rd_slice}];
    end
  end

  assign fwd_bus.ready = fwd_ready;
  assign fwd_rd_enable = fwd_bus.rd_enable;
  assign fwd_rd_ctx = fwd_bus.rd_ctx;

  // Element beats and events
  assign elem_bus.ready = elem_ready;
  assign elem_valid = elem_bus.valid;
  assign elem_data = elem_bus.data;
  assign elem_ctx = elem_bus.tag.ctx;
  assign elem_pos = elem_bus.tag.pos;
  assign elem_token = elem_bus.tag.token;
  assign elem_slice = elem_bus.tag.slice;
  assign elem_out_of_range = elem_bus.tag.out_of_range;
  assign elem_job_end = elem_bus.job_end;

  assign ev_valid = ev_bus.valid;
  assign ev_job = ev_bus.job;
  assign ev_kind = ev_bus.kind;
  assign ev_status = ev_bus.status;

  // Hold the design in reset from time zero until the testbench drives rst_n low, because a
  // random initial clock level can look like an edge before the first reset.
  logic reset_seen = 1'b0;
  logic dut_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign dut_rst_n = rst_n && reset_seen;

  sk_page_decoder #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .PLANE(PLANE)
  ) u_dut (
      .clk  (clk),
      .rst_n(dut_rst_n),
      .ctx  (ctx_bus),
      .beat (beat_bus),
      .fwd  (fwd_bus),
      .elem (elem_bus),
      .ev   (ev_bus)
  );

endmodule
