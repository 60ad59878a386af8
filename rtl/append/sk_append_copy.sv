// Append and page copy engine

module sk_append_copy
  import sk_pkg::*;
#(
    parameter int MAX_HEAD_DIM = 256
) (
    input logic                  clk,
    input logic                  rst_n,
          sk_cfg_if.core         cfg,
          sk_ctx_if.append       ctx,
          sk_cmd_if.sink         cmd,
          sk_rd_if.client        new_rd,
          sk_rd_if.client        copy_rd,
          sk_xlat_if.client      xlat,
          sk_wr_if.client        wr_append,
          sk_wr_if.cancel_client wr_copy,
          sk_fwd_if.buffer       fwd_k,
          sk_fwd_if.buffer       fwd_v,
          sk_event_if.source     ev
);

  // Connect forward buffer ports
  logic       [    CONTEXTS-1:0] fwd_ready;
  logic                          fill_enable    [2];
  logic       [       CTX_W-1:0] fill_ctx;
  logic       [TILE_TOKEN_W-1:0] fill_row;
  logic       [     SLICE_W-1:0] fill_slice;
  logic       [      DATA_W-1:0] fill_data;
  logic                          copy_request   [2];
  logic       [       CTX_W-1:0] copy_ctx;
  logic       [TILE_TOKEN_W-1:0] copy_row;
  logic       [     SLICE_W-1:0] copy_slice;
  logic                          copy_grant     [2];
  logic       [      DATA_W-1:0] copy_data      [2];

  // Collect engine events
  logic                          rows_ev_valid;
  logic       [       JOB_W-1:0] rows_ev_job;
  sk_event_e                     rows_ev_kind;
  sk_status_e                    rows_ev_status;
  logic                          rows_ev_taken;
  logic                          copy_ev_valid;
  logic       [       JOB_W-1:0] copy_ev_job;
  sk_status_e                    copy_ev_status;
  logic       [            63:0] copy_ev_data;
  logic                          copy_ev_taken;

  sk_append_copy_rows #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_rows (
      .clk         (clk),
      .rst_n       (rst_n),
      .kv_base     (cfg.kv_base),
      .frame_shift (cfg.frame_shift),
      .ctx_state   (ctx.ctx),
      .append_busy (ctx.append_busy),
      .fwd_ready   (fwd_ready),
      .new_rd      (new_rd),
      .xlat        (xlat),
      .wr_append   (wr_append),
      .fill_enable (fill_enable),
      .fill_ctx    (fill_ctx),
      .fill_row    (fill_row),
      .fill_slice  (fill_slice),
      .fill_data   (fill_data),
      .copy_request(copy_request),
      .copy_ctx    (copy_ctx),
      .copy_row    (copy_row),
      .copy_slice  (copy_slice),
      .copy_grant  (copy_grant),
      .copy_data   (copy_data),
      .ev_valid    (rows_ev_valid),
      .ev_job      (rows_ev_job),
      .ev_kind     (rows_ev_kind),
      .ev_status   (rows_ev_status),
      .ev_taken    (rows_ev_taken)
  );

  // Buffer forwarded K and V
  sk_append_copy_fwd #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_fwd_k (
      .clk         (clk),
      .rst_n       (rst_n),
      .ready       (fwd_ready),
      .fill_enable (fill_enable[0]),
      .fill_ctx    (fill_ctx),
      .fill_row    (fill_row),
      .fill_slice  (fill_slice),
      .fill_data   (fill_data),
      .copy_request(copy_request[0]),
      .copy_ctx    (copy_ctx),
      .copy_row    (copy_row),
      .copy_slice  (copy_slice),
      .copy_grant  (copy_grant[0]),
      .copy_data   (copy_data[0]),
      .fwd         (fwd_k)
  );

  sk_append_copy_fwd #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_fwd_v (
      .clk         (clk),
      .rst_n       (rst_n),
      .ready       (fwd_ready),
      .fill_enable (fill_enable[1]),
      .fill_ctx    (fill_ctx),
      .fill_row    (fill_row),
      .fill_slice  (fill_slice),
      .fill_data   (fill_data),
      .copy_request(copy_request[1]),
      .copy_ctx    (copy_ctx),
      .copy_row    (copy_row),
      .copy_slice  (copy_slice),
      .copy_grant  (copy_grant[1]),
      .copy_data   (copy_data[1]),
      .fwd         (fwd_v)
  );

  // Copy pages
  sk_append_copy_copy u_copy (
      .clk        (clk),
      .rst_n      (rst_n),
      .kv_base    (cfg.kv_base),
      .frame_shift(cfg.frame_shift),
      .cmd        (cmd),
      .copy_rd    (copy_rd),
      .wr_copy    (wr_copy),
      .ev_valid   (copy_ev_valid),
      .ev_job     (copy_ev_job),
      .ev_status  (copy_ev_status),
      .ev_data    (copy_ev_data),
      .ev_taken   (copy_ev_taken)
  );

  // Merge events, append first
  assign rows_ev_taken = rows_ev_valid;
  assign copy_ev_taken = copy_ev_valid && !rows_ev_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev.valid <= 1'b0;
    end else begin
      ev.valid <= rows_ev_valid || copy_ev_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rows_ev_valid) begin
      ev.job <= rows_ev_job;
      ev.kind <= rows_ev_kind;
      ev.status <= rows_ev_status;
      ev.data <= '0;
    end else if (copy_ev_valid) begin
      ev.job <= copy_ev_job;
      ev.kind <= EV_COPY_DONE;
      ev.status <= copy_ev_status;
      ev.data <= copy_ev_data;
    end
  end

endmodule
