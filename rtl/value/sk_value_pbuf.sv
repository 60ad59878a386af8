// Value array P row buffer

module sk_value_pbuf
  import sk_pkg::*;
#(
    parameter  int ROWS_PAR   = 8,
    localparam int GroupWidth = (MAX_ROWS / ROWS_PAR > 1) ? $clog2(MAX_ROWS / ROWS_PAR) : 1
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  sk_ctx_t                                   ctx_state         [CONTEXTS],
    // P rows
    input  logic                                      prow_valid,
    output logic                                      prow_ready,
    input  logic    [                      CTX_W-1:0] prow_ctx,
    input  logic    [                      ROW_W-1:0] prow_row,
    input  logic    [         TILE_TOKENS*FP32_W-1:0] prow_p,
    input  logic    [                     FP32_W-1:0] prow_alpha,
    input  logic                                      prow_o_zero,
    input  logic                                      prow_job_end,
    // Collected group or job end
    output logic                                      shadow_full,
    output logic                                      shadow_job_end,
    output logic    [                      CTX_W-1:0] shadow_ctx,
    output logic    [                 GroupWidth-1:0] shadow_group,
    output logic    [             ROWS_PAR*ROW_W-1:0] shadow_query_token,
    input  logic                                      shadow_take,
    // Group in the products, loaded the cycle after the take
    output logic    [ROWS_PAR*TILE_TOKENS*FP32_W-1:0] active_p,
    output logic    [            ROWS_PAR*FP32_W-1:0] active_alpha,
    output logic    [                   ROWS_PAR-1:0] active_o_zero
);

  // P16 values are never negative and their low eight fraction bits are zero
  localparam int PackedWidth = FP32_W - 1 - 8;
  localparam int LaneWidth = (ROWS_PAR > 1) ? $clog2(ROWS_PAR) : 1;
  localparam int RowShift = $clog2(ROWS_PAR);

  logic [TILE_TOKENS*PackedWidth-1:0] shadow_p[ROWS_PAR];
  logic [FP32_W-1:0] shadow_alpha[ROWS_PAR];
  logic [ROWS_PAR-1:0] shadow_o_zero;
  logic [ROWS_PAR-1:0] filled;
  logic [ROWS_PAR-1:0] taken_filled;
  logic swap;
  logic take;
  logic [LaneWidth-1:0] lane;
  logic last_row;
  logic [TILE_TOKENS*PackedWidth-1:0] packed_p;

  // Count the query token of each row
  // Rows arrive in order from row 0, so a count of rows within the group size
  // gives u = row / G without a divider.
  logic [ROW_W-1:0] next_query_token;
  logic [ROW_W-1:0] next_head;
  logic [ROW_W-1:0] row_query_token;
  logic [ROW_W-1:0] row_head;

  assign row_query_token = (prow_row == '0) ? '0 : next_query_token;
  assign row_head = (prow_row == '0) ? '0 : next_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_query_token <= '0;
      next_head <= '0;
    end else if (take && !prow_job_end) begin
      if (row_head + 1'b1 == ROW_W'(ctx_state[prow_ctx].job.group)) begin
        next_head <= '0;
        next_query_token <= row_query_token + 1'b1;
      end else begin
        next_head <= row_head + 1'b1;
        next_query_token <= row_query_token;
      end
    end
  end

  assign prow_ready = !shadow_full;
  assign take = prow_valid && prow_ready;
  assign lane = LaneWidth'(prow_row) & LaneWidth'(ROWS_PAR - 1);
  assign last_row = lane == LaneWidth'(ROWS_PAR - 1) ||
      ROWS_W'(prow_row) + 1'b1 == ctx_state[prow_ctx].job.rows;

  always_comb begin
    for (int token = 0; token < TILE_TOKENS; token++) begin
      packed_p[token*PackedWidth+:PackedWidth] = prow_p[token*FP32_W+8+:PackedWidth];
    end
  end

  // Collect one row group
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_full <= 1'b0;
      shadow_job_end <= 1'b0;
      filled <= '0;
      swap <= 1'b0;
      taken_filled <= '0;
    end else begin
      swap <= shadow_take;
      if (shadow_take) begin
        shadow_full <= 1'b0;
        filled <= '0;
        taken_filled <= filled;
      end else if (take) begin
        shadow_job_end <= prow_job_end;
        if (prow_job_end) begin
          shadow_full <= 1'b1;
        end else begin
          filled[lane] <= 1'b1;
          shadow_full  <= last_row;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      shadow_ctx   <= prow_ctx;
      shadow_group <= GroupWidth'(prow_row >> RowShift);
    end
  end

  for (genvar row = 0; row < ROWS_PAR; row++) begin : g_shadow
    always_ff @(posedge clk) begin
      if (take && !prow_job_end && lane == LaneWidth'(row)) begin
        shadow_p[row] <= packed_p;
        shadow_alpha[row] <= prow_alpha;
        shadow_o_zero[row] <= prow_o_zero;
        shadow_query_token[row*ROW_W+:ROW_W] <= row_query_token;
      end
    end
  end

  // Load the group into the products
  // Lanes past the job's last row take P = +0, alpha = +0 and a zero old O, so
  // their accumulator words stay defined.
  for (genvar row = 0; row < ROWS_PAR; row++) begin : g_active
    always_ff @(posedge clk) begin
      if (swap) begin
        active_alpha[row*FP32_W+:FP32_W] <= taken_filled[row] ? shadow_alpha[row] : '0;
        active_o_zero[row] <= !taken_filled[row] || shadow_o_zero[row];
        for (int token = 0; token < TILE_TOKENS; token++) begin
          active_p[(row*TILE_TOKENS+token)*FP32_W+:FP32_W] <= taken_filled[row] ?
              {1'b0, shadow_p[row][token*PackedWidth+:PackedWidth], 8'h00} : '0;
        end
      end
    end
  end

endmodule
