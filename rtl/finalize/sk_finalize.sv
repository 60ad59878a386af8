// Finalize and write master

module sk_finalize
  import sk_pkg::*;
  import sk_finalize_pkg::*;
#(
    parameter int LANES = 512,
    parameter int MAX_HEAD_DIM = 256
) (
    input logic                  clk,
    input logic                  rst_n,
          sk_ctx_if.finalize     ctx,
          sk_done_if.sink        done,
          sk_orw_if.reader       o,
          sk_ml_if.reader        ml,
          sk_wr_if.server        wr_record,
          sk_wr_if.server        wr_append,
          sk_wr_if.cancel_server wr_copy,
          sk_axi_wr_if.master    axi_w,
          sk_event_if.source     ev,
          sk_stat_if.finalize    stat
);

  localparam int RowsPar = LANES / 64;
  localparam int GroupWidth = $clog2(MAX_ROWS / RowsPar);
  localparam int FillWidth = $clog2(ROW_BEATS_MAX + 1);

  if (LANES != 64 && LANES != 128 && LANES != 256 && LANES != 512) begin : g_lanes_check
    $error("sk_finalize LANES must be 64, 128, 256 or 512");
  end
  if (MAX_HEAD_DIM != 64 && MAX_HEAD_DIM != 128 && MAX_HEAD_DIM != 256) begin : g_dim_check
    $error("sk_finalize MAX_HEAD_DIM must be 64, 128 or 256");
  end

  logic                                    job_valid;
  logic                                    job_ready;
  final_job_t                              job;
  logic                                    norm_ready;
  logic                                    norm_take;
  logic                                    killed_take;
  logic                                    out_ready;
  logic       [     CTX_W-1:0]             scale_ctx;
  logic       [GroupWidth-1:0]             scale_group;
  logic       [   RowsPar-1:0][FP32_W-1:0] scale_value;
  logic       [   RowsPar-1:0]             scale_masked;
  logic       [     CTX_W-1:0]             lse_ctx;
  logic       [LSE_BEAT_W-1:0]             lse_beat;
  logic       [    DATA_W-1:0]             lse_data;
  logic                                    buffer_write;
  logic       [  BUFFER_W-1:0]             buffer_write_address;
  logic       [    DATA_W-1:0]             buffer_write_data;
  logic                                    buffer_read;
  logic       [  BUFFER_W-1:0]             buffer_read_address;
  logic       [    DATA_W-1:0]             buffer_read_data;
  logic                                    filled_valid;
  logic       [ FillWidth-1:0]             filled_beats;
  logic                                    drained;
  logic                                    norm_release;
  logic       [     CTX_W-1:0]             norm_release_ctx;

  // Factors and LSE per row
  sk_finalize_rows #(
      .LANES(LANES)
  ) u_rows (
      .clk         (clk),
      .rst_n       (rst_n),
      .contexts    (ctx.ctx),
      .done        (done),
      .ml          (ml),
      .job_valid   (job_valid),
      .job_ready   (job_ready),
      .job         (job),
      .scale_ctx   (scale_ctx),
      .scale_group (scale_group),
      .scale_value (scale_value),
      .scale_masked(scale_masked),
      .lse_ctx     (lse_ctx),
      .lse_beat    (lse_beat),
      .lse_data    (lse_data)
  );

  // Hand a job to the normalizer and the writer together, or a killed job to the writer alone
  assign norm_take   = job_valid && !job.killed && norm_ready && out_ready;
  assign killed_take = job_valid && job.killed && out_ready && !norm_release;
  assign job_ready   = norm_take || killed_take;

  // Normalize O into output beats
  sk_finalize_norm #(
      .LANES       (LANES),
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_norm (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (norm_take),
      .job_ready     (norm_ready),
      .job_ctx       (job.ctx),
      .job_rows      (job.rows),
      .job_head_dim  (job.head_dim),
      .scale_ctx     (scale_ctx),
      .scale_group   (scale_group),
      .scale_value   (scale_value),
      .scale_masked  (scale_masked),
      .lse_ctx       (lse_ctx),
      .lse_beat      (lse_beat),
      .lse_data      (lse_data),
      .o             (o),
      .buffer_write  (buffer_write),
      .buffer_address(buffer_write_address),
      .buffer_data   (buffer_write_data),
      .filled_valid  (filled_valid),
      .filled_beats  (filled_beats),
      .drained       (drained),
      .release_valid (norm_release),
      .release_ctx   (norm_release_ctx)
  );

  // Release a context once finalize holds all it needs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx.release_valid <= 1'b0;
    end else begin
      ctx.release_valid <= norm_release || killed_take;
    end
  end

  always_ff @(posedge clk) begin
    ctx.release_ctx <= norm_release ? norm_release_ctx : job.ctx;
  end

  // Output and LSE beats waiting for their bursts
  sk_ram_1r1w #(
      .DEPTH(BUFFER_BEATS),
      .WIDTH(DATA_W)
  ) u_buffer (
      .clk          (clk),
      .write_enable (buffer_write),
      .write_address(buffer_write_address),
      .write_data   (buffer_write_data),
      .read_enable  (buffer_read),
      .read_address (buffer_read_address),
      .read_data    (buffer_read_data)
  );

  // Own output and LSE writes
  sk_wr_if output_wr ();

  sk_finalize_out #(
      .LANES(LANES)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (job_ready),
      .job_ready     (out_ready),
      .job           (job),
      .job_kill      (ctx.job_kill),
      .filled_valid  (filled_valid),
      .filled_beats  (filled_beats),
      .buffer_read   (buffer_read),
      .buffer_address(buffer_read_address),
      .buffer_data   (buffer_read_data),
      .drained       (drained),
      .wr            (output_wr.cancel_client),
      .ev            (ev)
  );

  // Single AXI write master
  sk_finalize_arb u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .output_wr (output_wr.cancel_server),
      .record_wr (wr_record),
      .append_wr (wr_append),
      .copy_wr   (wr_copy),
      .axi_w     (axi_w),
      .write_beat(stat.write_beat),
      .idle      (stat.write_idle)
  );

endmodule
