// Score array Q slice loader

module sk_score_qload
  import sk_pkg::*;
#(
    parameter int ROWS_PAR = 8,
    parameter int MAX_HEAD_DIM = 256,
    localparam int MaxSlices = MAX_HEAD_DIM / SLICE_DIMS,
    localparam int SliceWidth = $clog2(MaxSlices),
    localparam int GroupWidth = (MAX_ROWS / ROWS_PAR > 1) ? $clog2(MAX_ROWS / ROWS_PAR) : 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  sk_ctx_t                  ctx_state   [CONTEXTS],
    // Tiles in arrival order
    input  logic                     qtile_valid,
    output logic                     qtile_pop,
    input  logic    [     CTX_W-1:0] qtile_ctx,
    // Query read port
    output logic                     q_rd_enable,
    output logic    [     CTX_W-1:0] q_rd_ctx,
    output logic    [     ROW_W-1:0] q_rd_row,
    output logic    [   SLICE_W-1:0] q_rd_slice,
    input  logic    [    DATA_W-1:0] q_rd_data,
    // Next slice of the row group
    output logic                     shadow_valid,
    output logic    [    DATA_W-1:0] shadow_data [ROWS_PAR],
    output logic    [GroupWidth-1:0] shadow_group,
    output logic    [SliceWidth-1:0] shadow_slice,
    input  logic                     shadow_take
);

  // The store answers a read two cycles after it sees the request
  localparam int QReadLatency = 2;
  localparam int LaneWidth = (ROWS_PAR > 1) ? $clog2(ROWS_PAR) : 1;
  localparam int RowShift = $clog2(ROWS_PAR);

  typedef struct packed {
    logic [LaneWidth-1:0] lane;
    logic                 zero;
    logic                 last;
  } fill_t;

  logic                   tile_active;
  logic  [     CTX_W-1:0] tile_ctx;
  logic  [SliceWidth-1:0] slices_m1;
  logic  [GroupWidth-1:0] groups_m1;
  logic  [    ROWS_W-1:0] rows;
  logic  [GroupWidth-1:0] step_group;
  logic  [SliceWidth-1:0] step_slice;
  logic  [ LaneWidth-1:0] lane;
  logic                   loading;
  logic                   busy;
  logic                   start_ctx_ready;
  logic  [     CTX_W-1:0] start_ctx;
  logic                   step_start;
  logic                   lane_issue;
  logic                   lane_last;
  logic  [     ROW_W-1:0] lane_row;
  logic                   lane_zero;
  fill_t                  fill_in;
  fill_t                  fill_out;
  logic                   fill_valid;

  // Start the next step once the shadow is free
  always_comb begin
    start_ctx = tile_active ? tile_ctx : qtile_ctx;
    start_ctx_ready = ctx_state[start_ctx].q_ready || ctx_state[start_ctx].kill;
    step_start = !busy && !shadow_valid && (tile_active || qtile_valid) && start_ctx_ready;
    qtile_pop = step_start && !tile_active;
  end

  // Select the row of the current lane
  always_comb begin
    lane_issue = loading;
    lane_last  = lane == LaneWidth'(ROWS_PAR - 1);
    lane_row   = ROW_W'((ROW_W'(step_group) << RowShift) | ROW_W'(lane));
    lane_zero  = ROWS_W'(lane_row) >= rows;
  end

  // Walk the steps of each tile
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_active <= 1'b0;
      loading <= 1'b0;
      busy <= 1'b0;
      lane <= '0;
      step_group <= '0;
      step_slice <= '0;
      tile_ctx <= '0;
      slices_m1 <= '0;
      groups_m1 <= '0;
      rows <= '0;
    end else begin
      if (qtile_pop) begin
        tile_active <= 1'b1;
        tile_ctx <= qtile_ctx;
        step_group <= '0;
        step_slice <= '0;
        slices_m1 <= SliceWidth'(head_dim_elems(
            ctx_state[qtile_ctx].job.head_dim
        ) / SLICE_DIMS - 1);
        rows <= ctx_state[qtile_ctx].job.rows;
        groups_m1 <= GroupWidth'((ctx_state[qtile_ctx].job.rows + ROWS_W'(ROWS_PAR - 1)) >>
                                 RowShift) - 1'b1;
      end
      if (step_start) begin
        loading <= 1'b1;
        busy <= 1'b1;
        lane <= '0;
      end else if (lane_issue) begin
        lane <= lane + 1'b1;
        if (lane_last) begin
          loading <= 1'b0;
          if (step_slice != slices_m1) begin
            step_slice <= step_slice + 1'b1;
          end else begin
            step_slice <= '0;
            if (step_group != groups_m1) begin
              step_group <= step_group + 1'b1;
            end else begin
              tile_active <= 1'b0;
            end
          end
        end
      end
      if (fill_valid && fill_out.last) begin
        busy <= 1'b0;
      end
    end
  end

  // Register the read request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_rd_enable <= 1'b0;
    end else begin
      q_rd_enable <= lane_issue && !lane_zero;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_issue) begin
      q_rd_ctx   <= tile_ctx;
      q_rd_row   <= lane_row;
      q_rd_slice <= SLICE_W'(step_slice);
    end
  end

  // Track each lane until its data returns
  assign fill_in = '{lane: lane, zero: lane_zero, last: lane_last};

  sk_delay #(
      .WIDTH ($bits(fill_t)),
      .STAGES(1 + QReadLatency)
  ) u_fill_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lane_issue),
      .in_data  (fill_in),
      .out_valid(fill_valid),
      .out_data (fill_out)
  );

  // Fill shadow rows, zero beyond the job's rows
  for (genvar row = 0; row < ROWS_PAR; row++) begin : g_shadow
    always_ff @(posedge clk) begin
      if (fill_valid && fill_out.lane == LaneWidth'(row)) begin
        shadow_data[row] <= fill_out.zero ? '0 : q_rd_data;
      end
    end
  end

  // Track the shadow and its step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= 1'b0;
      shadow_group <= '0;
      shadow_slice <= '0;
    end else begin
      if (fill_valid && fill_out.last) begin
        shadow_valid <= 1'b1;
      end else if (shadow_take) begin
        shadow_valid <= 1'b0;
      end
      if (step_start) begin
        shadow_group <= tile_active ? step_group : '0;
        shadow_slice <= tile_active ? step_slice : '0;
      end
    end
  end

endmodule
