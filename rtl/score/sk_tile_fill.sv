// K and V tile fill control

module sk_tile_fill
  import sk_pkg::*;
#(
    parameter  int MAX_HEAD_DIM = 256,
    localparam int MaxSlices    = MAX_HEAD_DIM / SLICE_DIMS,
    localparam int SliceWidth   = $clog2(MaxSlices),
    localparam int CountWidth   = $clog2(TILE_TOKENS * MaxSlices + 1),
    localparam int BaseWidth    = TOKEN_W - TILE_TOKEN_W
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  sk_ctx_t                        ctx_state     [CONTEXTS],
    // Element stream, without its data
    input  logic                           elem_valid,
    output logic                           elem_ready,
    // The slice field addresses the storage only
    /* verilator lint_off UNUSEDSIGNAL */
    input  sk_elem_tag_t                   elem_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           elem_job_end,
    // Extra room needed to open a tile
    input  logic                           open_ready,
    output logic                           tile_open,
    // Buffer write of the accepted beat
    output logic                           write_enable,
    output logic                           write_buffer,
    // Tile and job-end items in arrival order
    output logic                           item_valid,
    input  logic                           item_pop,
    output logic                           item_job_end,
    output logic                           item_buffer,
    output logic         [      CTX_W-1:0] item_ctx,
    // Fill state per buffer
    output logic         [            1:0] complete,
    output logic         [  BaseWidth-1:0] tile_base     [       2],
    output logic         [TILE_TOKENS-1:0] out_of_range  [       2],
    input  logic                           release_valid,
    input  logic                           release_buffer,
    // Readiness of one slice of one buffer
    input  logic                           check_buffer,
    input  logic         [ SliceWidth-1:0] check_slice,
    output logic                           slice_ready
);

  localparam int ItemDepth = 4;

  typedef struct packed {
    logic             job_end;
    logic             buffer;
    logic [CTX_W-1:0] ctx;
  } item_t;

  logic [1:0] busy;
  logic [CountWidth-1:0] written[2];
  logic [CountWidth-1:0] slice_floor[2];
  logic in_tile;
  logic [CountWidth-1:0] tile_beats;
  logic [CountWidth-1:0] tile_last_beat;
  logic item_in_ready;
  logic tile_request;
  logic data_take;
  logic end_take;
  logic close_partial;
  logic tile_done;
  item_t item_in;
  item_t item_head;
  // The queue is deep enough for every tile and job end in flight
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(ItemDepth + 1)-1:0] item_count;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [CountWidth-1:0] slices_of(sk_head_dim_e code);
    return CountWidth'(head_dim_elems(code) / SLICE_DIMS);
  endfunction

  // Accept a beat
  // A job end that arrives inside a tile closes the tile first, so a killed job
  // whose decoder dropped part of a tile still drains through the array.
  always_comb begin
    tile_request = !in_tile && elem_valid && !elem_job_end;
    close_partial = in_tile && elem_valid && elem_job_end;
    data_take = elem_valid && !elem_job_end &&
        (in_tile || (!busy[write_buffer] && item_in_ready && open_ready));
    end_take = elem_valid && elem_job_end && !in_tile && item_in_ready;
    elem_ready = data_take || end_take;
    tile_done = (in_tile && data_take && tile_beats == tile_last_beat) || close_partial;
    tile_open = tile_request && data_take;
    write_enable = data_take;
  end

  assign item_in = '{job_end: elem_job_end, buffer: write_buffer, ctx: elem_tag.ctx};

  // Track the tile being filled
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_tile <= 1'b0;
      write_buffer <= 1'b0;
      tile_beats <= '0;
      tile_last_beat <= '0;
    end else begin
      if (tile_done) begin
        in_tile <= 1'b0;
        write_buffer <= !write_buffer;
      end else if (tile_open) begin
        in_tile <= 1'b1;
        tile_last_beat <= CountWidth'(TILE_TOKENS) * slices_of(
            ctx_state[elem_tag.ctx].job.head_dim
        ) - 1'b1;
      end
      if (data_take) begin
        tile_beats <= in_tile ? tile_beats + 1'b1 : CountWidth'(1);
      end
    end
  end

  // Track buffer ownership and progress
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    logic here;

    assign here = write_buffer == 1'(buffer);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy[buffer] <= 1'b0;
        complete[buffer] <= 1'b0;
        written[buffer] <= '0;
        slice_floor[buffer] <= '0;
        tile_base[buffer] <= '0;
        out_of_range[buffer] <= '0;
      end else begin
        if (here && tile_open) begin
          busy[buffer] <= 1'b1;
          complete[buffer] <= 1'b0;
          written[buffer] <= CountWidth'(1);
          slice_floor[buffer] <= CountWidth'(TILE_TOKENS - 1) * slices_of(
              ctx_state[elem_tag.ctx].job.head_dim
          );
          tile_base[buffer] <= elem_tag.pos[TOKEN_W-1:TILE_TOKEN_W];
          out_of_range[buffer] <= TILE_TOKENS'(elem_tag.out_of_range) << elem_tag.token;
        end else begin
          if (here && in_tile && data_take) begin
            written[buffer] <= written[buffer] + 1'b1;
            out_of_range[buffer][elem_tag.token] <= elem_tag.out_of_range;
          end
          if (here && tile_done) begin
            complete[buffer] <= 1'b1;
          end
          if (release_valid && release_buffer == 1'(buffer)) begin
            busy[buffer] <= 1'b0;
          end
        end
      end
    end
  end

  // Check slice readiness
  // Slice s of a tile can be read once token 15 has written it, that is after
  // 15 * S + s + 1 beats, or once the tile is closed.
  assign slice_ready = complete[check_buffer] ||
      written[check_buffer] > slice_floor[check_buffer] + CountWidth'(check_slice);

  // Queue items for the sequencer
  sk_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(ItemDepth)
  ) u_item_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tile_open || end_take),
      .in_ready (item_in_ready),
      .in_data  (item_in),
      .out_valid(item_valid),
      .out_ready(item_pop),
      .out_data (item_head),
      .count    (item_count)
  );

  assign item_job_end = item_head.job_end;
  assign item_buffer = item_head.buffer;
  assign item_ctx = item_head.ctx;

endmodule
