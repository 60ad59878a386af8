// Softmax group preparation and running maxima

module sk_softmax_prep
  import sk_pkg::*;
  import sk_arith_pkg::fp32_t;
#(
    parameter  int ROWS_PAR   = 8,
    localparam int LaneWidth  = (ROWS_PAR > 1) ? $clog2(ROWS_PAR) : 1,
    localparam int GroupWidth = (MAX_ROWS / ROWS_PAR > 1) ? $clog2(MAX_ROWS / ROWS_PAR) : 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  sk_ctx_t                       ctx_state        [CONTEXTS],
    // Tiles and job ends
    input  logic                          tile_valid,
    output logic                          tile_pop,
    input  logic                          tile_job_end,
    input  logic    [          CTX_W-1:0] tile_ctx,
    input  logic                          tile_buffer,
    input  logic    [       GroupWidth:0] groups_ready     [       2],
    // Tile maxima
    output logic                          max_read_enable,
    output logic                          max_read_buffer,
    output logic    [     GroupWidth-1:0] max_read_group,
    input  logic    [ROWS_PAR*FP32_W-1:0] max_read_data,
    // Prepared group or job end
    output logic                          ready_valid,
    input  logic                          ready_take,
    output logic                          ready_job_end,
    output logic    [          CTX_W-1:0] ready_ctx,
    output logic                          ready_buffer,
    output logic    [     GroupWidth-1:0] ready_group,
    output logic    [      LaneWidth-1:0] ready_rows_m1,
    output logic                          ready_last_group,
    output logic    [ROWS_PAR*FP32_W-1:0] ready_m_new,
    output logic    [ROWS_PAR*FP32_W-1:0] ready_m_old,
    output logic    [       ROWS_PAR-1:0] ready_contributed
);

  localparam int Groups = MAX_ROWS / ROWS_PAR;
  localparam int RowShift = $clog2(ROWS_PAR);

  logic tile_active;
  logic [CTX_W-1:0] cur_ctx;
  logic cur_buffer;
  logic [GroupWidth-1:0] group;
  logic [GroupWidth-1:0] groups_m1;
  logic [ROWS_W-1:0] rows;
  logic slot_free;
  logic busy;
  logic group_start;
  logic end_start;
  logic stage1;
  logic stage2;
  logic stage1_job_end;
  logic stage2_job_end;
  logic [GroupWidth-1:0] stage1_group;
  logic [GroupWidth-1:0] stage2_group;
  logic [LaneWidth-1:0] stage1_rows_m1;
  logic [LaneWidth-1:0] stage2_rows_m1;
  logic stage1_last;
  logic stage2_last;
  logic [CTX_W-1:0] stage1_ctx;
  logic [CTX_W-1:0] stage2_ctx;
  logic stage1_buffer;
  logic stage2_buffer;
  fp32_t running_max[Groups][ROWS_PAR];
  logic [ROWS_PAR-1:0] contributed[Groups];
  fp32_t m_old[ROWS_PAR];
  logic [ROWS_PAR-1:0] c_old;
  fp32_t m_new[ROWS_PAR];
  logic [ROWS_W-1:0] rows_left;
  logic [LaneWidth-1:0] rows_m1;

  // Start a group once its maxima are written and the output slot frees up
  always_comb begin
    busy = stage1 || stage2;
    slot_free = !ready_valid || ready_take;
    group_start = tile_active && !busy && slot_free &&
        groups_ready[cur_buffer] > (GroupWidth + 1)'(group);
    end_start = !tile_active && !busy && slot_free && tile_valid && tile_job_end;
    tile_pop = (!tile_active && !busy && tile_valid && !tile_job_end) || end_start;
    rows_left = rows - (ROWS_W'(group) << RowShift);
    rows_m1 = (rows_left >= ROWS_W'(ROWS_PAR)) ? LaneWidth'(ROWS_PAR - 1) : LaneWidth'(rows_left - 1'b1);
  end

  // Walk the groups of each tile
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_active <= 1'b0;
      group <= '0;
      groups_m1 <= '0;
      rows <= '0;
      cur_ctx <= '0;
      cur_buffer <= 1'b0;
    end else if (tile_pop && !tile_job_end) begin
      tile_active <= 1'b1;
      group <= '0;
      cur_ctx <= tile_ctx;
      cur_buffer <= tile_buffer;
      rows <= ctx_state[tile_ctx].job.rows;
      groups_m1 <= GroupWidth'((ctx_state[tile_ctx].job.rows + ROWS_W'(ROWS_PAR - 1)) >> RowShift) - 1'b1;
    end else if (group_start) begin
      group <= group + 1'b1;
      if (group == groups_m1) begin
        tile_active <= 1'b0;
      end
    end
  end

  // Read the tile maxima
  assign max_read_enable = group_start;
  assign max_read_buffer = cur_buffer;
  assign max_read_group  = group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1 <= 1'b0;
      stage2 <= 1'b0;
    end else begin
      stage1 <= group_start || end_start;
      stage2 <= stage1;
    end
  end

  always_ff @(posedge clk) begin
    if (group_start || end_start) begin
      stage1_job_end <= end_start;
      stage1_group   <= group;
      stage1_rows_m1 <= rows_m1;
      stage1_last    <= group == groups_m1;
      stage1_ctx     <= end_start ? tile_ctx : cur_ctx;
      stage1_buffer  <= cur_buffer;
    end
    if (stage1) begin
      stage2_job_end <= stage1_job_end;
      stage2_group   <= stage1_group;
      stage2_rows_m1 <= stage1_rows_m1;
      stage2_last    <= stage1_last;
      stage2_ctx     <= stage1_ctx;
      stage2_buffer  <= stage1_buffer;
    end
  end

  // Compute the new running maximum per row
  for (genvar row = 0; row < ROWS_PAR; row++) begin : g_row
    // The prepared group is taken in order, so the cell valid is not read
    /* verilator lint_off UNUSEDSIGNAL */
    logic max_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    sk_fp32_max u_max (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (stage1 && !stage1_job_end),
        .in_a      (running_max[stage1_group][row]),
        .in_b      (fp32_t'(max_read_data[row*FP32_W+:FP32_W])),
        .out_valid (max_valid),
        .out_result(m_new[row])
    );

    always_ff @(posedge clk) begin
      if (stage1) begin
        m_old[row] <= running_max[stage1_group][row];
        c_old[row] <= contributed[stage1_group][row];
      end
    end
  end

  // Keep the running state of the job's rows
  // The store resets its copy at dispatch, and this copy is reset at each job
  // end, so both start every job from minus infinity.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < Groups; entry++) begin
        contributed[entry] <= '0;
        for (int row = 0; row < ROWS_PAR; row++) begin
          running_max[entry][row] <= FP32_NEG_INF;
        end
      end
    end else if (stage2 && stage2_job_end) begin
      for (int entry = 0; entry < Groups; entry++) begin
        contributed[entry] <= '0;
        for (int row = 0; row < ROWS_PAR; row++) begin
          running_max[entry][row] <= FP32_NEG_INF;
        end
      end
    end else if (stage2) begin
      for (int row = 0; row < ROWS_PAR; row++) begin
        running_max[stage2_group][row] <= m_new[row];
        contributed[stage2_group][row] <= c_old[row] || (m_new[row] != FP32_NEG_INF);
      end
    end
  end

  // Hold the prepared group
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_valid <= 1'b0;
    end else if (stage2) begin
      ready_valid <= 1'b1;
    end else if (ready_take) begin
      ready_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage2) begin
      ready_job_end <= stage2_job_end;
      ready_ctx <= stage2_ctx;
      ready_buffer <= stage2_buffer;
      ready_group <= stage2_group;
      ready_rows_m1 <= stage2_rows_m1;
      ready_last_group <= stage2_last;
      ready_contributed <= c_old;
      for (int row = 0; row < ROWS_PAR; row++) begin
        ready_m_new[row*FP32_W+:FP32_W] <= m_new[row];
        ready_m_old[row*FP32_W+:FP32_W] <= m_old[row];
      end
    end
  end

endmodule
