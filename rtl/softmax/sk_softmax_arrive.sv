// Softmax score arrival and tile maxima

module sk_softmax_arrive
  import sk_pkg::*;
  import sk_arith_pkg::fp32_t;
#(
    parameter  int ROWS_PAR   = 8,
    localparam int GroupWidth = (MAX_ROWS / ROWS_PAR > 1) ? $clog2(MAX_ROWS / ROWS_PAR) : 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Score beats
    input  logic                       score_valid,
    input  logic [          CTX_W-1:0] score_ctx,
    input  logic [     GroupWidth-1:0] score_group,
    input  logic [   TILE_TOKEN_W-1:0] score_token,
    input  logic [ROWS_PAR*FP32_W-1:0] score_data,
    input  logic                       score_job_end,
    input  logic                       score_tile_start,
    // Bank write
    output logic                       write_valid,
    output logic                       write_buffer,
    // Tile maxima of complete groups, one cycle read latency
    output logic [       GroupWidth:0] groups_ready    [2],
    input  logic                       max_read_enable,
    input  logic                       max_read_buffer,
    input  logic [     GroupWidth-1:0] max_read_group,
    output logic [ROWS_PAR*FP32_W-1:0] max_read_data,
    // Tiles and job ends in arrival order
    output logic                       tile_valid,
    input  logic                       tile_pop,
    output logic                       tile_job_end,
    output logic [          CTX_W-1:0] tile_ctx,
    output logic                       tile_buffer
);

  localparam int TileDepth = 4;

  typedef struct packed {
    logic             job_end;
    logic [CTX_W-1:0] ctx;
    logic             buffer;
  } tile_t;

  logic last_buffer;
  logic data_beat;
  logic first_beat;
  logic group_done;
  logic done_buffer;
  logic [GroupWidth-1:0] done_group;
  fp32_t running[ROWS_PAR];
  tile_t tile_in;
  tile_t tile_head;
  // The queue holds at most two tiles and two job ends, so its flags are not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic tile_in_ready;
  logic [$clog2(TileDepth + 1)-1:0] tile_count;
  logic [ROWS_PAR-1:0] running_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick the tile buffer of each beat
  assign data_beat = score_valid && !score_job_end;
  assign write_valid = data_beat;
  assign write_buffer = score_tile_start ? !last_buffer : last_buffer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_buffer <= 1'b1;
    end else if (data_beat) begin
      last_buffer <= write_buffer;
    end
  end

  // Flag the first beat of each group
  // Take the flag from the previous beat's token, so that no token decode sits
  // in front of the running-maximum loop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_beat <= 1'b1;
    end else if (data_beat) begin
      first_beat <= score_token == TILE_TOKEN_W'(TILE_TOKENS - 1);
    end
  end

  // Track the running maximum per row
  // The score array sends the 16 beats of a group back to back, so each
  // maximum feeds the next beat directly.
  for (genvar row = 0; row < ROWS_PAR; row++) begin : g_max
    sk_fp32_max u_max (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (data_beat),
        .in_a      (fp32_t'(score_data[row*FP32_W+:FP32_W])),
        .in_b      (first_beat ? fp32_t'(FP32_NEG_INF) : running[row]),
        .out_valid (running_valid[row]),
        .out_result(running[row])
    );
  end

  // Mark the group complete after token 15
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_done <= 1'b0;
    end else begin
      group_done <= data_beat && score_token == TILE_TOKEN_W'(TILE_TOKENS - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (data_beat) begin
      done_buffer <= write_buffer;
      done_group  <= score_group;
    end
  end

  // Store tile maxima per buffer and group
  logic [ROWS_PAR*FP32_W-1:0] max_write_data;

  always_comb begin
    for (int row = 0; row < ROWS_PAR; row++) begin
      max_write_data[row*FP32_W+:FP32_W] = running[row];
    end
  end

  sk_ram_1r1w #(
      .DEPTH(2 * (MAX_ROWS / ROWS_PAR)),
      .WIDTH(ROWS_PAR * FP32_W)
  ) u_max_ram (
      .clk          (clk),
      .write_enable (group_done),
      .write_address({done_buffer, done_group}),
      .write_data   (max_write_data),
      .read_enable  (max_read_enable),
      .read_address ({max_read_buffer, max_read_group}),
      .read_data    (max_read_data)
  );

  // Count complete groups per buffer
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_ready
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        groups_ready[buffer] <= '0;
      end else if (data_beat && score_tile_start && write_buffer == 1'(buffer)) begin
        groups_ready[buffer] <= '0;
      end else if (group_done && done_buffer == 1'(buffer)) begin
        groups_ready[buffer] <= groups_ready[buffer] + 1'b1;
      end
    end
  end

  // Queue tiles and job ends
  assign tile_in = '{job_end: score_job_end, ctx: score_ctx, buffer: write_buffer};

  sk_fifo #(
      .WIDTH($bits(tile_t)),
      .DEPTH(TileDepth)
  ) u_tile_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (score_valid && (score_job_end || score_tile_start)),
      .in_ready (tile_in_ready),
      .in_data  (tile_in),
      .out_valid(tile_valid),
      .out_ready(tile_pop),
      .out_data (tile_head),
      .count    (tile_count)
  );

  assign tile_job_end = tile_head.job_end;
  assign tile_ctx = tile_head.ctx;
  assign tile_buffer = tile_head.buffer;

endmodule
