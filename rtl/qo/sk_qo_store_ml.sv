// Running max, sum and contribution flags

module sk_qo_store_ml
  import sk_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      clear_valid,
    input logic          [CTX_W-1:0] clear_ctx,
          sk_ml_if.store             ml,
          sk_ml_if.store             ml_final
);

  logic [FP32_W-1:0] m_value    [CONTEXTS][MAX_ROWS];
  logic [FP32_W-1:0] l_value    [CONTEXTS][MAX_ROWS];
  logic              contributed[CONTEXTS][MAX_ROWS];

  // Clear at dispatch, write per row
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    for (genvar r = 0; r < MAX_ROWS; r++) begin : g_row
      logic write_here;

      assign write_here = ml.wr_enable && ml.wr_ctx == CTX_W'(c) && ml.wr_row == ROW_W'(r);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          contributed[c][r] <= 1'b0;
          m_value[c][r] <= FP32_NEG_INF;
        end else if (clear_valid && clear_ctx == CTX_W'(c)) begin
          contributed[c][r] <= 1'b0;
          m_value[c][r] <= FP32_NEG_INF;
        end else if (write_here) begin
          contributed[c][r] <= ml.wr_contributed;
          m_value[c][r] <= ml.wr_m;
        end
      end

      // Leave the sum undefined until the first contribution
      always_ff @(posedge clk) begin
        if (write_here) begin
          l_value[c][r] <= ml.wr_l;
        end
      end
    end
  end

  // Read with one cycle of latency
  // A read of the row written in the same cycle returns the new values.
  typedef struct packed {
    logic [FP32_W-1:0] m;
    logic [FP32_W-1:0] l;
    logic              contributed;
  } row_value_t;

  function automatic row_value_t row_value(logic [CTX_W-1:0] ctx, logic [ROW_W-1:0] row);
    if (ml.wr_enable && ml.wr_ctx == ctx && ml.wr_row == row) begin
      return '{m: ml.wr_m, l: ml.wr_l, contributed: ml.wr_contributed};
    end
    return '{m: m_value[ctx][row], l: l_value[ctx][row], contributed: contributed[ctx][row]};
  endfunction

  always_ff @(posedge clk) begin
    if (ml.rd_enable) begin
      {ml.rd_m, ml.rd_l, ml.rd_contributed} <= row_value(ml.rd_ctx, ml.rd_row);
    end
    if (ml_final.rd_enable) begin
      {ml_final.rd_m, ml_final.rd_l, ml_final.rd_contributed} <=
          row_value(ml_final.rd_ctx, ml_final.rd_row);
    end
  end

endmodule
