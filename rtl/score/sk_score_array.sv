// Score array

module sk_score_array
  import sk_pkg::*;
#(
    parameter int LANES = 512,
    parameter int MAX_HEAD_DIM = 256
) (
    input logic              clk,
    input logic              rst_n,
          sk_ctx_if.user     ctx,
          sk_elem_if.sink    k,
          sk_qrd_if.reader   q,
          sk_score_if.source score
);

  localparam int RowsPar = LANES / 64;
  localparam int RowShift = $clog2(RowsPar);
  localparam int MaxSlices = MAX_HEAD_DIM / SLICE_DIMS;
  localparam int SliceWidth = $clog2(MaxSlices);
  localparam int GroupWidth = (MAX_ROWS / RowsPar > 1) ? $clog2(MAX_ROWS / RowsPar) : 1;
  localparam int BaseWidth = TOKEN_W - TILE_TOKEN_W;
  localparam int HeadWidth = 4;
  localparam int StepWidth = (RowsPar > 1) ? $clog2(RowsPar) : 1;
  localparam int QtileDepth = 4;
  localparam int TileAddressWidth = 1 + TILE_TOKEN_W + SliceWidth;
  // Cover the K read and copy, product, 32-input tree and accumulator add
  localparam int DrainDelay = 1 + 1 + 1 + 2 * $clog2(SLICE_DIMS) + 2;

  if (LANES != 64 && LANES != 128 && LANES != 256 && LANES != 512) begin : g_lanes_check
    $error("sk_score_array LANES must be 64, 128, 256 or 512");
  end
  if (MAX_HEAD_DIM != 64 && MAX_HEAD_DIM != 128 && MAX_HEAD_DIM != 256) begin : g_dim_check
    $error("sk_score_array MAX_HEAD_DIM must be 64, 128 or 256");
  end

  // Buffer the K tiles
  logic                    item_valid;
  logic                    item_pop;
  logic                    item_job_end;
  logic                    item_buffer;
  logic [       CTX_W-1:0] item_ctx;
  logic                    qtile_valid;
  logic                    qtile_pop;
  logic [       CTX_W-1:0] qtile_ctx;
  logic [   BaseWidth-1:0] tile_base      [2];
  logic [ TILE_TOKENS-1:0] out_of_range   [2];
  logic                    slice_ready;
  logic                    release_valid;
  logic                    issue_valid;
  logic [      DATA_W-1:0] k_data;

  // Hold the issue position
  logic                    active;
  logic                    cur_buffer;
  logic [       CTX_W-1:0] cur_ctx;
  logic [  SliceWidth-1:0] slices_m1;
  logic [  GroupWidth-1:0] groups_m1;
  logic [  GroupWidth-1:0] group;
  logic [  SliceWidth-1:0] slice;
  logic [TILE_TOKEN_W-1:0] token;

  // Track the K tile fill
  // Slice readiness already covers a closed tile
  /* verilator lint_off UNUSEDSIGNAL */
  logic [             1:0] complete;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    qtile_in_ready;
  logic                    tile_open;
  logic                    write_enable;
  logic                    write_buffer;

  sk_tile_fill #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_fill (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_state     (ctx.ctx),
      .elem_valid    (k.valid),
      .elem_ready    (k.ready),
      .elem_tag      (k.tag),
      .elem_job_end  (k.job_end),
      .open_ready    (qtile_in_ready),
      .tile_open     (tile_open),
      .write_enable  (write_enable),
      .write_buffer  (write_buffer),
      .item_valid    (item_valid),
      .item_pop      (item_pop),
      .item_job_end  (item_job_end),
      .item_buffer   (item_buffer),
      .item_ctx      (item_ctx),
      .complete      (complete),
      .tile_base     (tile_base),
      .out_of_range  (out_of_range),
      .release_valid (release_valid),
      .release_buffer(cur_buffer),
      .check_buffer  (active ? cur_buffer : item_buffer),
      .check_slice   (active ? slice : '0),
      .slice_ready   (slice_ready)
  );

  // Queue tiles for the Q loader
  // The queue is deep enough for every tile in flight
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QtileDepth + 1)-1:0] qtile_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(QtileDepth)
  ) u_qtile_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tile_open),
      .in_ready (qtile_in_ready),
      .in_data  (k.tag.ctx),
      .out_valid(qtile_valid),
      .out_ready(qtile_pop),
      .out_data (qtile_ctx),
      .count    (qtile_count)
  );

  // Store token slices
  sk_ram_1r1w #(
      .DEPTH(2 * TILE_TOKENS * MaxSlices),
      .WIDTH(DATA_W)
  ) u_tile_ram (
      .clk          (clk),
      .write_enable (write_enable),
      .write_address(TileAddressWidth'({write_buffer, k.tag.token, k.tag.slice[SliceWidth-1:0]})),
      .write_data   (k.data),
      .read_enable  (issue_valid),
      .read_address (TileAddressWidth'({active ? cur_buffer : item_buffer, token, slice})),
      .read_data    (k_data)
  );

  // Load Q slices ahead
  logic                  shadow_valid;
  logic [    DATA_W-1:0] shadow_data  [RowsPar];
  logic [GroupWidth-1:0] shadow_group;
  logic [SliceWidth-1:0] shadow_slice;
  logic                  slice_start;

  sk_score_qload #(
      .ROWS_PAR    (RowsPar),
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_qload (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_state   (ctx.ctx),
      .qtile_valid (qtile_valid),
      .qtile_pop   (qtile_pop),
      .qtile_ctx   (qtile_ctx),
      .q_rd_enable (q.rd_enable),
      .q_rd_ctx    (q.rd_ctx),
      .q_rd_row    (q.rd_row),
      .q_rd_slice  (q.rd_slice),
      .q_rd_data   (q.rd_data),
      .shadow_valid(shadow_valid),
      .shadow_data (shadow_data),
      .shadow_group(shadow_group),
      .shadow_slice(shadow_slice),
      .shadow_take (slice_start)
  );

  // Find the last step of each loop
  logic tile_start;
  logic job_end_take;
  logic last_push_done;
  logic overwrite_ok;
  logic last_token;
  logic last_slice;
  logic last_group;

  always_comb begin
    last_token = token == TILE_TOKEN_W'(TILE_TOKENS - 1);
    last_slice = slice == slices_m1;
    last_group = group == groups_m1;
  end

  // Issue one token slice per cycle
  always_comb begin
    tile_start = !active && item_valid && !item_job_end && slice_ready && shadow_valid &&
        overwrite_ok;
    slice_start = tile_start ||
        (active && token == '0 && slice_ready && shadow_valid && (slice != '0 || overwrite_ok));
    issue_valid = slice_start || (active && token != '0);
    last_push_done = active && last_group && last_slice && token != '0;
    job_end_take = item_valid && item_job_end && (!active || last_push_done);
    item_pop = tile_start || job_end_take;
    release_valid = active && issue_valid && last_token && last_slice && last_group;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      group  <= '0;
      slice  <= '0;
      token  <= '0;
    end else begin
      if (tile_start) begin
        active <= 1'b1;
        group  <= '0;
        slice  <= '0;
        token  <= TILE_TOKEN_W'(1);
      end else if (issue_valid) begin
        token <= token + 1'b1;
        if (last_token) begin
          if (!last_slice) begin
            slice <= slice + 1'b1;
          end else begin
            slice <= '0;
            if (!last_group) begin
              group <= group + 1'b1;
            end else begin
              group  <= '0;
              active <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Latch tile parameters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_buffer <= 1'b0;
      cur_ctx <= '0;
      slices_m1 <= '0;
      groups_m1 <= '0;
    end else if (tile_start) begin
      cur_buffer <= item_buffer;
      cur_ctx <= item_ctx;
      slices_m1 <= SliceWidth'(head_dim_elems(ctx.ctx[item_ctx].job.head_dim) / SLICE_DIMS - 1);
      groups_m1 <= GroupWidth'((ctx.ctx[item_ctx].job.rows + ROWS_W'(RowsPar - 1)) >> RowShift) -
          1'b1;
    end
  end

  // Step each lane's query token
  // Row r belongs to query token r / G. Each lane steps its own row by one per
  // cycle at the start of a group, so no divider is needed.
  logic [    ROW_W-1:0] query_token   [RowsPar];
  logic [HeadWidth-1:0] head_index    [RowsPar];
  logic [HeadWidth-1:0] group_size_m1;
  logic                 stepping;
  logic                 step_init;
  logic [StepWidth-1:0] step_count;
  logic                 group_start;
  logic [    CTX_W-1:0] group_ctx;

  assign group_start = slice_start && (tile_start || slice == '0);
  assign group_ctx   = tile_start ? item_ctx : cur_ctx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stepping <= 1'b0;
      step_init <= 1'b0;
      step_count <= '0;
      group_size_m1 <= '0;
    end else if (group_start) begin
      step_init  <= tile_start;
      step_count <= '0;
      stepping   <= !tile_start || RowsPar > 1;
      if (tile_start) begin
        group_size_m1 <= HeadWidth'(ctx.ctx[group_ctx].job.group - 1'b1);
      end
    end else if (stepping) begin
      step_count <= step_count + 1'b1;
      if (step_init ? step_count == StepWidth'(RowsPar - 2) :
                      step_count == StepWidth'(RowsPar - 1)) begin
        stepping <= 1'b0;
      end
    end
  end

  for (genvar lane = 0; lane < RowsPar; lane++) begin : g_lane_row
    always_ff @(posedge clk) begin
      if (group_start && tile_start) begin
        query_token[lane] <= '0;
        head_index[lane]  <= '0;
      end else if (stepping && (!step_init || int'(step_count) < lane)) begin
        if (head_index[lane] == group_size_m1) begin
          head_index[lane]  <= '0;
          query_token[lane] <= query_token[lane] + 1'b1;
        end else begin
          head_index[lane] <= head_index[lane] + 1'b1;
        end
      end
    end
  end

  // Multiply, sum and accumulate
  logic drain_read;
  logic [TILE_TOKEN_W-1:0] drain_token;
  logic [RowsPar*FP32_W-1:0] drain_data;
  logic sum_valid;
  logic acc_write;

  sk_score_mac #(
      .ROWS_PAR(RowsPar)
  ) u_mac (
      .clk        (clk),
      .rst_n      (rst_n),
      .issue_valid(issue_valid),
      .issue_token(token),
      .issue_first(slice == '0),
      .q_load     (slice_start),
      .q_shadow   (shadow_data),
      .k_data     (k_data),
      .drain_read (drain_read),
      .drain_token(drain_token),
      .drain_data (drain_data),
      .sum_valid  (sum_valid),
      .acc_write  (acc_write)
  );

  // Drain, scale and mask
  logic push_valid;
  logic [RowsPar*ROW_W-1:0] push_query_token;

  always_comb begin
    push_valid = job_end_take || (active && token == '0 && last_slice && issue_valid);
    for (int lane = 0; lane < RowsPar; lane++) begin
      push_query_token[lane*ROW_W+:ROW_W] = query_token[lane];
    end
  end

  sk_score_drain #(
      .ROWS_PAR   (RowsPar),
      .DRAIN_DELAY(DrainDelay)
  ) u_drain (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctx_state         (ctx.ctx),
      .push_valid        (push_valid),
      .push_job_end      (job_end_take),
      .push_tile_start   (!job_end_take && group == '0),
      .push_ctx          (job_end_take ? item_ctx : cur_ctx),
      .push_group        (group),
      .push_base         (tile_base[cur_buffer]),
      .push_out_of_range (out_of_range[cur_buffer]),
      .push_query_token  (push_query_token),
      .overwrite_ok      (overwrite_ok),
      .drain_read        (drain_read),
      .drain_token       (drain_token),
      .drain_data        (drain_data),
      .score_valid       (score.valid),
      .score_ctx         (score.ctx),
      .score_group       (score.group),
      .score_token       (score.token),
      .score_data        (score.score),
      .score_job_end     (score.job_end),
      .score_tile_start  (score.tile_start),
      .score_tile_release(score.tile_release)
  );

endmodule
