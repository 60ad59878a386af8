// Finalize row factors and LSE

module sk_finalize_rows
  import sk_pkg::*;
  import sk_arith_pkg::fp32_t;
  import sk_finalize_pkg::*;
#(
    parameter int LANES = 512,
    localparam int RowsPar = LANES / 64,
    localparam int GroupWidth = $clog2(MAX_ROWS / RowsPar)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  sk_ctx_t                                     contexts    [CONTEXTS],
           sk_done_if.sink                              done,
           sk_ml_if.reader                              ml,
    output logic                                        job_valid,
    input  logic                                        job_ready,
    output final_job_t                                  job,
    input  logic           [     CTX_W-1:0]             scale_ctx,
    input  logic           [GroupWidth-1:0]             scale_group,
    output logic           [   RowsPar-1:0][FP32_W-1:0] scale_value,
    output logic           [   RowsPar-1:0]             scale_masked,
    input  logic           [     CTX_W-1:0]             lse_ctx,
    input  logic           [LSE_BEAT_W-1:0]             lse_beat,
    output logic           [    DATA_W-1:0]             lse_data
);

  // Cell latencies, checked against the cells by the bound checker
  localparam int RecipLatency = 8;
  localparam int Log2Latency = 6;
  localparam int MulLatency = 2;
  localparam int AddLatency = 2;
  localparam int ResultLatency = RecipLatency + MulLatency;

  if (Log2Latency + AddLatency + MulLatency != ResultLatency) begin : g_latency_check
    $error("sk_finalize_rows scale and LSE paths must have equal latency");
  end

  typedef enum logic [1:0] {
    ROWS_IDLE,
    ROWS_READ,
    ROWS_WAIT,
    ROWS_HAND
  } rows_state_e;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic             last;
    logic             masked;
  } row_info_t;

  rows_state_e                 state;
  rows_state_e                 state_next;
  logic                        accept;
  logic                        read_last;
  logic         [   CTX_W-1:0] job_ctx;
  logic         [   JOB_W-1:0] job_id;
  logic                        job_killed;
  logic         [  ROWS_W-1:0] job_rows;
  sk_head_dim_e                job_head_dim;
  logic         [  ADDR_W-1:0] job_out_addr;
  logic         [  ADDR_W-1:0] job_lse_addr;
  logic         [  FP32_W-1:0] v_scale;
  logic         [   ROW_W-1:0] last_row;
  logic         [  FP32_W-1:0] scale_store  [CONTEXTS] [MAX_ROWS];
  logic         [  FP32_W-1:0] lse_store    [CONTEXTS] [MAX_ROWS];
  logic         [MAX_ROWS-1:0] masked_store [CONTEXTS];
  logic                        data_valid;
  row_info_t                   data_info;
  logic                        result_valid;
  row_info_t                   result_info;

  assign accept = done.valid && done.ready;
  assign read_last = ml.rd_row == last_row;

  // Sequence one job at a time
  always_comb begin
    state_next = state;
    case (state)
      ROWS_IDLE: begin
        if (accept) begin
          state_next = contexts[done.ctx].kill ? ROWS_HAND : ROWS_READ;
        end
      end
      ROWS_READ: begin
        if (read_last) begin
          state_next = ROWS_WAIT;
        end
      end
      ROWS_WAIT: begin
        if (result_valid && result_info.last) begin
          state_next = ROWS_HAND;
        end
      end
      default: begin
        if (job_ready) begin
          state_next = ROWS_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ROWS_IDLE;
      done.ready <= 1'b0;
      ml.rd_enable <= 1'b0;
    end else begin
      state <= state_next;
      done.ready <= state_next == ROWS_IDLE;
      ml.rd_enable <= state_next == ROWS_READ;
    end
  end

  // Capture the job, which the store may replace after release
  always_ff @(posedge clk) begin
    if (accept) begin
      job_ctx <= done.ctx;
      job_id <= contexts[done.ctx].job.job;
      job_killed <= contexts[done.ctx].kill;
      job_rows <= contexts[done.ctx].job.rows;
      job_head_dim <= contexts[done.ctx].job.head_dim;
      job_out_addr <= contexts[done.ctx].job.out_addr;
      job_lse_addr <= contexts[done.ctx].job.lse_addr;
      v_scale <= contexts[done.ctx].job.v_scale;
      last_row <= ROW_W'(contexts[done.ctx].job.rows - 1'b1);
    end
  end

  // Read m, l and the contribution flag of every row
  always_ff @(posedge clk) begin
    if (accept) begin
      ml.rd_ctx <= done.ctx;
      ml.rd_row <= '0;
    end else if (state == ROWS_READ) begin
      ml.rd_row <= ml.rd_row + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_valid <= 1'b0;
    end else begin
      data_valid <= ml.rd_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (ml.rd_enable) begin
      data_info.row  <= ml.rd_row;
      data_info.last <= read_last;
    end
  end

  assign data_info.masked = !ml.rd_contributed || ml.rd_m == FP32_NEG_INF;

  // Scale factor r = v_scale * recip(l)
  logic  recip_valid;
  fp32_t recip_result;
  logic  scale_valid;
  fp32_t scale_result;

  sk_recip u_recip (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (data_valid),
      .in_a      (fp32_t'(ml.rd_l)),
      .out_valid (recip_valid),
      .out_result(recip_result)
  );

  sk_fp32_mul u_scale_mul (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (recip_valid),
      .in_a      (fp32_t'(v_scale)),
      .in_b      (recip_result),
      .out_valid (scale_valid),
      .out_result(scale_result)
  );

  // LSE = (m + log2(l)) * ln 2
  logic               log2_valid;
  fp32_t              log2_result;
  logic  [FP32_W-1:0] m_delayed;
  // The log2 valid paces the add, so the delayed valid is only for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic               m_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               sum_valid;
  fp32_t              sum_result;
  logic               lse_valid;
  fp32_t              lse_result;

  sk_log2 u_log2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (data_valid),
      .in_a      (fp32_t'(ml.rd_l)),
      .out_valid (log2_valid),
      .out_result(log2_result)
  );

  sk_delay #(
      .WIDTH (FP32_W),
      .STAGES(Log2Latency)
  ) u_m_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_valid),
      .in_data  (ml.rd_m),
      .out_valid(m_valid),
      .out_data (m_delayed)
  );

  sk_fp32_add u_lse_add (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (log2_valid),
      .in_a      (fp32_t'(m_delayed)),
      .in_b      (log2_result),
      .out_valid (sum_valid),
      .out_result(sum_result)
  );

  sk_fp32_mul u_lse_mul (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (sum_valid),
      .in_a      (sum_result),
      .in_b      (fp32_t'(FP32_LN2)),
      .out_valid (lse_valid),
      .out_result(lse_result)
  );

  // Carry the row beside both paths
  sk_delay #(
      .WIDTH ($bits(row_info_t)),
      .STAGES(ResultLatency)
  ) u_row_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_valid),
      .in_data  (data_info),
      .out_valid(result_valid),
      .out_data (result_info)
  );

  // Keep factors, LSE and masked flags per context
  always_ff @(posedge clk) begin
    if (scale_valid) begin
      scale_store[job_ctx][result_info.row] <= scale_result;
    end
    if (lse_valid) begin
      lse_store[job_ctx][result_info.row] <= result_info.masked ? FP32_NEG_INF : lse_result;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      masked_store[done.ctx] <= '0;
    end else if (result_valid) begin
      masked_store[job_ctx][result_info.row] <= result_info.masked;
    end
  end

  // Hand the job on
  assign job_valid = state == ROWS_HAND;

  always_comb begin
    job.job = job_id;
    job.killed = job_killed;
    job.ctx = job_ctx;
    job.rows = job_rows;
    job.head_dim = job_head_dim;
    job.out_addr = job_out_addr;
    job.lse_addr = job_lse_addr;
    job.masked = masked_store[job_ctx];
  end

  // Read ports for the normalizer
  always_comb begin
    for (int row = 0; row < RowsPar; row++) begin
      scale_value[row]  = scale_store[scale_ctx][ROW_W'(scale_group*RowsPar+row)];
      scale_masked[row] = masked_store[scale_ctx][ROW_W'(scale_group*RowsPar+row)];
    end
  end

  always_comb begin
    for (int lane = 0; lane < LSE_PER_BEAT; lane++) begin
      lse_data[lane*FP32_W+:FP32_W] = lse_store[lse_ctx][ROW_W'(lse_beat*LSE_PER_BEAT+lane)];
    end
  end

endmodule
