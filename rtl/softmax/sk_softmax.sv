// Online softmax

module sk_softmax
  import sk_pkg::*;
  import sk_arith_pkg::fp32_t;
#(
    parameter int LANES = 512
) (
    input logic             clk,
    input logic             rst_n,
          sk_ctx_if.user    ctx,
          sk_score_if.sink  score,
          sk_ml_if.user     ml,
          sk_prow_if.source prow
);

  localparam int RowsPar = LANES / 64;
  localparam int ExpLanes = (RowsPar > 1) ? RowsPar / 2 : 1;
  localparam int Chunks = TILE_TOKENS / ExpLanes;
  localparam int ChunkWidth = $clog2(Chunks);
  localparam int LaneWidth = (RowsPar > 1) ? $clog2(RowsPar) : 1;
  localparam int GroupWidth = (MAX_ROWS / RowsPar > 1) ? $clog2(MAX_ROWS / RowsPar) : 1;
  // Size the P queue for the reservation loop
  // At LANES = 512 a row keeps its entry for 17 cycles, from its first chunk
  // until the pop is counted, and rows issue every four cycles. Four entries
  // would stall the issue at every fifth row.
  localparam int ProwDepth = 5;
  localparam int ProwCountWidth = $clog2(ProwDepth + 1);

  if (LANES != 64 && LANES != 128 && LANES != 256 && LANES != 512) begin : g_lanes_check
    $error("sk_softmax LANES must be 64, 128, 256 or 512");
  end

  // Receive scores and tile maxima
  logic                      write_valid;
  logic                      write_buffer;
  logic [      GroupWidth:0] groups_ready    [2];
  logic                      max_read_enable;
  logic                      max_read_buffer;
  logic [    GroupWidth-1:0] max_read_group;
  logic [RowsPar*FP32_W-1:0] max_read_data;
  logic                      tile_valid;
  logic                      tile_pop;
  logic                      tile_job_end;
  logic [         CTX_W-1:0] tile_ctx;
  logic                      tile_buffer;

  sk_softmax_arrive #(
      .ROWS_PAR(RowsPar)
  ) u_arrive (
      .clk             (clk),
      .rst_n           (rst_n),
      .score_valid     (score.valid),
      .score_ctx       (score.ctx),
      .score_group     (score.group),
      .score_token     (score.token),
      .score_data      (score.score),
      .score_job_end   (score.job_end),
      .score_tile_start(score.tile_start),
      .write_valid     (write_valid),
      .write_buffer    (write_buffer),
      .groups_ready    (groups_ready),
      .max_read_enable (max_read_enable),
      .max_read_buffer (max_read_buffer),
      .max_read_group  (max_read_group),
      .max_read_data   (max_read_data),
      .tile_valid      (tile_valid),
      .tile_pop        (tile_pop),
      .tile_job_end    (tile_job_end),
      .tile_ctx        (tile_ctx),
      .tile_buffer     (tile_buffer)
  );

  // Prepare groups
  logic                      ready_valid;
  logic                      ready_take;
  logic                      ready_job_end;
  logic [         CTX_W-1:0] ready_ctx;
  logic                      ready_buffer;
  logic [    GroupWidth-1:0] ready_group;
  logic [     LaneWidth-1:0] ready_rows_m1;
  logic                      ready_last_group;
  logic [RowsPar*FP32_W-1:0] ready_m_new;
  logic [RowsPar*FP32_W-1:0] ready_m_old;
  logic [       RowsPar-1:0] ready_contributed;

  sk_softmax_prep #(
      .ROWS_PAR(RowsPar)
  ) u_prep (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_state        (ctx.ctx),
      .tile_valid       (tile_valid),
      .tile_pop         (tile_pop),
      .tile_job_end     (tile_job_end),
      .tile_ctx         (tile_ctx),
      .tile_buffer      (tile_buffer),
      .groups_ready     (groups_ready),
      .max_read_enable  (max_read_enable),
      .max_read_buffer  (max_read_buffer),
      .max_read_group   (max_read_group),
      .max_read_data    (max_read_data),
      .ready_valid      (ready_valid),
      .ready_take       (ready_take),
      .ready_job_end    (ready_job_end),
      .ready_ctx        (ready_ctx),
      .ready_buffer     (ready_buffer),
      .ready_group      (ready_group),
      .ready_rows_m1    (ready_rows_m1),
      .ready_last_group (ready_last_group),
      .ready_m_new      (ready_m_new),
      .ready_m_old      (ready_m_old),
      .ready_contributed(ready_contributed)
  );

  // Hold the current group
  logic                      active;
  logic [         CTX_W-1:0] cur_ctx;
  logic                      cur_buffer;
  logic [    GroupWidth-1:0] cur_group;
  logic [     LaneWidth-1:0] cur_rows_m1;
  logic                      cur_last_group;
  logic [RowsPar*FP32_W-1:0] cur_m_new;
  logic [RowsPar*FP32_W-1:0] cur_m_old;
  logic [       RowsPar-1:0] cur_contributed;
  logic [     LaneWidth-1:0] lane;
  logic [    ChunkWidth-1:0] chunk;
  logic [ProwCountWidth-1:0] reserved;
  logic                      room;
  logic                      group_take;
  logic                      end_issue;
  logic                      chunk_issue;
  logic                      row_start;
  logic                      last_chunk;
  logic                      last_lane;
  logic                      prow_pop;

  // Issue one chunk of one row per cycle
  // A row issues only with a P queue entry reserved for it, because the
  // exponent pipelines cannot stall.
  always_comb begin
    room = reserved != ProwCountWidth'(ProwDepth);
    group_take = !active && ready_valid && !ready_job_end && room;
    end_issue = !active && ready_valid && ready_job_end && room;
    ready_take = group_take || end_issue;
    last_chunk = chunk == ChunkWidth'(Chunks - 1);
    last_lane = lane == cur_rows_m1;
    row_start = group_take || (active && chunk == '0 && room);
    chunk_issue = row_start || (active && chunk != '0);
    prow_pop = prow.valid && prow.ready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      lane <= '0;
      chunk <= '0;
      reserved <= '0;
    end else begin
      if (group_take) begin
        active <= 1'b1;
        lane   <= '0;
        chunk  <= ChunkWidth'(1);
      end else if (chunk_issue) begin
        chunk <= chunk + 1'b1;
        if (last_chunk) begin
          lane <= lane + 1'b1;
          if (last_lane) begin
            active <= 1'b0;
          end
        end
      end
      reserved <= reserved + ProwCountWidth'(row_start || end_issue) - ProwCountWidth'(prow_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (group_take) begin
      cur_ctx <= ready_ctx;
      cur_buffer <= ready_buffer;
      cur_group <= ready_group;
      cur_rows_m1 <= ready_rows_m1;
      cur_last_group <= ready_last_group;
      cur_m_new <= ready_m_new;
      cur_m_old <= ready_m_old;
      cur_contributed <= ready_contributed;
    end
  end

  // Select chunk fields
  logic                   issue_buffer;
  logic  [GroupWidth-1:0] issue_group;
  logic  [ LaneWidth-1:0] issue_lane;
  logic  [     CTX_W-1:0] issue_ctx;
  logic  [     ROW_W-1:0] issue_row;
  fp32_t                  issue_m_new;
  fp32_t                  issue_m_old;
  logic                   issue_contributed;

  always_comb begin
    issue_buffer = active ? cur_buffer : ready_buffer;
    issue_group = active ? cur_group : ready_group;
    issue_lane = active ? lane : '0;
    issue_ctx = active ? cur_ctx : ready_ctx;
    issue_row = ROW_W'((ROW_W'(issue_group) << $clog2(RowsPar)) | ROW_W'(issue_lane));
    issue_m_new = active ? fp32_t'(cur_m_new[32'(lane)*FP32_W+:FP32_W]) :
        fp32_t'(ready_m_new[FP32_W-1:0]);
    issue_m_old = active ? fp32_t'(cur_m_old[32'(lane)*FP32_W+:FP32_W]) :
        fp32_t'(ready_m_old[FP32_W-1:0]);
    issue_contributed = active ? cur_contributed[lane] : ready_contributed[0];
  end

  // Release a tile buffer after its last read
  // The release trails the last issue by two cycles, because the score banks
  // register their read address before the read.
  logic last_issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_issue <= 1'b0;
      score.tile_release <= 1'b0;
    end else begin
      last_issue <= active && chunk_issue && last_chunk && last_lane && cur_last_group;
      score.tile_release <= last_issue;
    end
  end

  // Read the score banks
  logic [ExpLanes*FP32_W-1:0] sigma;

  sk_softmax_sbuf #(
      .ROWS_PAR(RowsPar)
  ) u_sbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_valid (write_valid),
      .write_buffer(write_buffer),
      .write_group (score.group),
      .write_token (score.token),
      .write_data  (score.score),
      .read_valid  (chunk_issue),
      .read_buffer (issue_buffer),
      .read_group  (issue_group),
      .read_lane   (issue_lane),
      .read_chunk  (active ? chunk : '0),
      .read_data   (sigma)
  );

  // Compute exponentials
  logic                        exp_valid;
  logic                        exp_job_end;
  logic  [          CTX_W-1:0] exp_ctx;
  logic  [          ROW_W-1:0] exp_row;
  logic  [     ChunkWidth-1:0] exp_chunk;
  logic                        exp_last_chunk;
  fp32_t                       exp_m_new;
  logic                        exp_contributed;
  logic  [ExpLanes*FP32_W-1:0] exp_p;
  fp32_t                       exp_alpha;

  sk_softmax_exp #(
      .ROWS_PAR(RowsPar)
  ) u_exp (
      .clk              (clk),
      .rst_n            (rst_n),
      .issue_valid      (chunk_issue || end_issue),
      .issue_job_end    (end_issue),
      .issue_ctx        (issue_ctx),
      .issue_row        (issue_row),
      .issue_chunk      (active ? chunk : '0),
      .issue_first_chunk(row_start),
      .issue_last_chunk (active && last_chunk),
      .issue_m_new      (issue_m_new),
      .issue_m_old      (issue_m_old),
      .issue_contributed(issue_contributed),
      .sigma            (sigma),
      .out_valid        (exp_valid),
      .out_job_end      (exp_job_end),
      .out_ctx          (exp_ctx),
      .out_row          (exp_row),
      .out_chunk        (exp_chunk),
      .out_last_chunk   (exp_last_chunk),
      .out_m_new        (exp_m_new),
      .out_contributed  (exp_contributed),
      .out_p            (exp_p),
      .out_alpha        (exp_alpha)
  );

  // Assemble rows, sums and P output
  sk_softmax_row #(
      .ROWS_PAR  (RowsPar),
      .PROW_DEPTH(ProwDepth)
  ) u_row (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (exp_valid),
      .in_job_end       (exp_job_end),
      .in_ctx           (exp_ctx),
      .in_row           (exp_row),
      .in_chunk         (exp_chunk),
      .in_last_chunk    (exp_last_chunk),
      .in_m_new         (exp_m_new),
      .in_contributed   (exp_contributed),
      .in_p             (exp_p),
      .in_alpha         (exp_alpha),
      .ml_rd_enable     (ml.rd_enable),
      .ml_rd_ctx        (ml.rd_ctx),
      .ml_rd_row        (ml.rd_row),
      .ml_rd_l          (ml.rd_l),
      .ml_rd_m          (ml.rd_m),
      .ml_rd_contributed(ml.rd_contributed),
      .ml_wr_enable     (ml.wr_enable),
      .ml_wr_ctx        (ml.wr_ctx),
      .ml_wr_row        (ml.wr_row),
      .ml_wr_m          (ml.wr_m),
      .ml_wr_l          (ml.wr_l),
      .ml_wr_contributed(ml.wr_contributed),
      .prow_valid       (prow.valid),
      .prow_ready       (prow.ready),
      .prow_ctx         (prow.ctx),
      .prow_row         (prow.row),
      .prow_p           (prow.p),
      .prow_alpha       (prow.alpha),
      .prow_o_zero      (prow.o_zero),
      .prow_job_end     (prow.job_end)
  );

endmodule
