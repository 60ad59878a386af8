// Softmax row assembly, sum update and P output

module sk_softmax_row
  import sk_pkg::*;
  import sk_arith_pkg::fp32_t;
#(
    parameter  int ROWS_PAR   = 8,
    parameter  int PROW_DEPTH = 4,
    localparam int ExpLanes   = (ROWS_PAR > 1) ? ROWS_PAR / 2 : 1,
    localparam int Chunks     = TILE_TOKENS / ExpLanes,
    localparam int ChunkWidth = $clog2(Chunks)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // P chunks in row order
    input  logic                           in_valid,
    input  logic                           in_job_end,
    input  logic  [             CTX_W-1:0] in_ctx,
    input  logic  [             ROW_W-1:0] in_row,
    input  logic  [        ChunkWidth-1:0] in_chunk,
    input  logic                           in_last_chunk,
    input  fp32_t                          in_m_new,
    input  logic                           in_contributed,
    input  logic  [   ExpLanes*FP32_W-1:0] in_p,
    input  fp32_t                          in_alpha,
    // Running max and sum store
    output logic                           ml_rd_enable,
    output logic  [             CTX_W-1:0] ml_rd_ctx,
    output logic  [             ROW_W-1:0] ml_rd_row,
    input  logic  [            FP32_W-1:0] ml_rd_l,
    // Compared with the local running state by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [            FP32_W-1:0] ml_rd_m,
    input  logic                           ml_rd_contributed,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           ml_wr_enable,
    output logic  [             CTX_W-1:0] ml_wr_ctx,
    output logic  [             ROW_W-1:0] ml_wr_row,
    output logic  [            FP32_W-1:0] ml_wr_m,
    output logic  [            FP32_W-1:0] ml_wr_l,
    output logic                           ml_wr_contributed,
    // P rows
    output logic                           prow_valid,
    input  logic                           prow_ready,
    output logic  [             CTX_W-1:0] prow_ctx,
    output logic  [             ROW_W-1:0] prow_row,
    output logic  [TILE_TOKENS*FP32_W-1:0] prow_p,
    output logic  [            FP32_W-1:0] prow_alpha,
    output logic                           prow_o_zero,
    output logic                           prow_job_end
);

  localparam int TreeLatency = 2 * $clog2(TILE_TOKENS);
  localparam int MulLatency = 2;
  localparam int AddLatency = 2;
  localparam int MlReadLatency = 1;
  // P16 values are never negative and their low eight fraction bits are zero
  localparam int PackedWidth = FP32_W - 1 - 8;
  localparam int LeadStages = TreeLatency - MulLatency - MlReadLatency - 1;

  typedef struct packed {
    logic             update;
    logic             first;
    logic [CTX_W-1:0] ctx;
    logic [ROW_W-1:0] row;
    fp32_t            alpha;
    fp32_t            m_new;
  } record_t;

  typedef struct packed {
    logic                               job_end;
    logic [CTX_W-1:0]                   ctx;
    logic [ROW_W-1:0]                   row;
    logic [TILE_TOKENS*PackedWidth-1:0] p;
    fp32_t                              alpha;
    logic                               o_zero;
  } entry_t;

  fp32_t collected[TILE_TOKENS];
  fp32_t [TILE_TOKENS-1:0] full_row;
  logic row_done;

  // Collect the chunks of a row
  always_ff @(posedge clk) begin
    if (in_valid && !in_job_end) begin
      for (int lane = 0; lane < ExpLanes; lane++) begin
        collected[32'(in_chunk)*ExpLanes+lane] <= fp32_t'(in_p[lane*FP32_W+:FP32_W]);
      end
    end
  end

  always_comb begin
    for (int token = 0; token < TILE_TOKENS; token++) begin
      full_row[token] = (token / ExpLanes == 32'(in_chunk)) ?
          fp32_t'(in_p[(token%ExpLanes)*FP32_W+:FP32_W]) : collected[token];
    end
    row_done = in_valid && !in_job_end && in_last_chunk;
  end

  // Sum the row's P
  fp32_t row_sum;
  // The record delay carries the valid that is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic  row_sum_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_fp32_add_tree #(
      .INPUTS(TILE_TOKENS)
  ) u_tree (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (row_done),
      .in_data   (full_row),
      .out_valid (row_sum_valid),
      .out_result(row_sum)
  );

  // Carry the row record through the sum update
  // Each stage reads only the fields it needs from its copy of the record
  /* verilator lint_off UNUSEDSIGNAL */
  record_t record_in;
  record_t record_read;
  record_t record_mul;
  record_t record_add;
  record_t record_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic read_valid;
  logic mul_valid;
  logic add_valid;
  logic write_valid;

  assign record_in = '{
          update: in_m_new != fp32_t'(FP32_NEG_INF),
          first: !in_contributed,
          ctx: in_ctx,
          row: in_row,
          alpha: in_alpha,
          m_new: in_m_new
      };

  sk_delay #(
      .WIDTH ($bits(record_t)),
      .STAGES(LeadStages)
  ) u_read_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row_done),
      .in_data  (record_in),
      .out_valid(read_valid),
      .out_data (record_read)
  );

  sk_delay #(
      .WIDTH ($bits(record_t)),
      .STAGES(1 + MlReadLatency)
  ) u_mul_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid),
      .in_data  (record_read),
      .out_valid(mul_valid),
      .out_data (record_mul)
  );

  sk_delay #(
      .WIDTH ($bits(record_t)),
      .STAGES(MulLatency)
  ) u_add_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_valid),
      .in_data  (record_mul),
      .out_valid(add_valid),
      .out_data (record_add)
  );

  sk_delay #(
      .WIDTH ($bits(record_t)),
      .STAGES(AddLatency)
  ) u_write_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (add_valid),
      .in_data  (record_add),
      .out_valid(write_valid),
      .out_data (record_write)
  );

  // Read the old sum
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ml_rd_enable <= 1'b0;
    end else begin
      ml_rd_enable <= read_valid && record_read.update;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      ml_rd_ctx <= record_read.ctx;
      ml_rd_row <= record_read.row;
    end
  end

  // Update l = alpha * l + sum, the old l +0 at the first contribution
  fp32_t scaled_sum;
  fp32_t new_sum;
  // The record delays carry the valids that are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic  scaled_valid;
  logic  new_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_fp32_mul u_scale (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (mul_valid && record_mul.update),
      .in_a      (record_mul.alpha),
      .in_b      (fp32_t'(ml_rd_l)),
      .out_valid (scaled_valid),
      .out_result(scaled_sum)
  );

  sk_fp32_add u_sum (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (add_valid && record_add.update),
      .in_a      (record_add.first ? fp32_t'('0) : scaled_sum),
      .in_b      (row_sum),
      .out_valid (new_valid),
      .out_result(new_sum)
  );

  // Write the new max and sum
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ml_wr_enable <= 1'b0;
    end else begin
      ml_wr_enable <= write_valid && record_write.update;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      ml_wr_ctx <= record_write.ctx;
      ml_wr_row <= record_write.row;
      ml_wr_m <= record_write.m_new;
      ml_wr_l <= new_sum;
      ml_wr_contributed <= 1'b1;
    end
  end

  // Queue P rows
  entry_t entry_in;
  entry_t entry_out;
  // Space is reserved before a row issues, so the queue flags are not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic entry_ready;
  logic [$clog2(PROW_DEPTH + 1)-1:0] prow_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    entry_in.job_end = in_job_end;
    entry_in.ctx = in_ctx;
    entry_in.row = in_row;
    entry_in.alpha = in_alpha;
    entry_in.o_zero = !in_contributed;
    for (int token = 0; token < TILE_TOKENS; token++) begin
      entry_in.p[token*PackedWidth+:PackedWidth] = full_row[token][FP32_W-2:8];
    end
  end

  sk_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(PROW_DEPTH)
  ) u_prow_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row_done || (in_valid && in_job_end)),
      .in_ready (entry_ready),
      .in_data  (entry_in),
      .out_valid(prow_valid),
      .out_ready(prow_ready),
      .out_data (entry_out),
      .count    (prow_count)
  );

  always_comb begin
    prow_ctx = entry_out.ctx;
    prow_row = entry_out.row;
    prow_alpha = entry_out.alpha;
    prow_o_zero = entry_out.o_zero;
    prow_job_end = entry_out.job_end;
    for (int token = 0; token < TILE_TOKENS; token++) begin
      prow_p[token*FP32_W+:FP32_W] = {1'b0, entry_out.p[token*PackedWidth+:PackedWidth], 8'h00};
    end
  end

endmodule
