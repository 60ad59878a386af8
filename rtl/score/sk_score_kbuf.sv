// Score array K tile buffer

module sk_score_kbuf
  import sk_pkg::*;
#(
    parameter  int MAX_HEAD_DIM = 256,
    localparam int MaxSlices    = MAX_HEAD_DIM / SLICE_DIMS,
    localparam int SliceWidth   = $clog2(MaxSlices),
    localparam int CountWidth   = $clog2(TILE_TOKENS * MaxSlices + 1),
    localparam int BaseWidth    = TOKEN_W - TILE_TOKEN_W
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  sk_ctx_t                         ctx_state     [CONTEXTS],
    // Element stream
    input  logic                            elem_valid,
    output logic                            elem_ready,
    input  logic         [      DATA_W-1:0] elem_data,
    input  sk_elem_tag_t                    elem_tag,
    input  logic                            elem_job_end,
    // Tile and job-end items in arrival order
    output logic                            item_valid,
    input  logic                            item_pop,
    output logic                            item_job_end,
    output logic                            item_buffer,
    output logic         [       CTX_W-1:0] item_ctx,
    output logic         [   BaseWidth-1:0] item_base,
    // Tiles for the Q loader
    output logic                            qtile_valid,
    input  logic                            qtile_pop,
    output logic         [       CTX_W-1:0] qtile_ctx,
    // Fill state per buffer
    output logic         [  CountWidth-1:0] written       [       2],
    output logic         [             1:0] complete,
    output logic         [ TILE_TOKENS-1:0] out_of_range  [       2],
    input  logic                            release_valid,
    input  logic                            release_buffer,
    // Slice read port, one cycle latency
    input  logic                            read_enable,
    input  logic                            read_buffer,
    input  logic         [TILE_TOKEN_W-1:0] read_token,
    input  logic         [  SliceWidth-1:0] read_slice,
    output logic         [      DATA_W-1:0] read_data
);

  localparam int ItemDepth = 4;
  localparam int AddressWidth = 1 + TILE_TOKEN_W + SliceWidth;

  typedef struct packed {
    logic                 job_end;
    logic                 buffer;
    logic [CTX_W-1:0]     ctx;
    logic [BaseWidth-1:0] base;
  } item_t;

  logic [1:0] busy;
  logic write_buffer;
  logic in_tile;
  logic [CountWidth-1:0] tile_beats;
  logic [CountWidth-1:0] tile_last_beat;
  logic item_in_ready;
  logic qtile_in_ready;
  logic tile_open;
  logic data_take;
  logic end_take;
  logic close_partial;
  logic tile_done;
  item_t item_in;
  item_t item_head;
  logic item_push;
  // Both queues are deep enough for every tile and job end in flight, so their
  // occupancy is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(ItemDepth + 1)-1:0] item_count;
  logic [$clog2(ItemDepth + 1)-1:0] qtile_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Count beats per tile
  function automatic logic [CountWidth-1:0] beats_per_tile(sk_head_dim_e code);
    return CountWidth'(TILE_TOKENS * head_dim_elems(code) / SLICE_DIMS);
  endfunction

  // Accept a beat
  // A job end that arrives inside a tile closes the tile first, so a killed job
  // whose decoder dropped part of a tile still drains through the array.
  always_comb begin
    tile_open = !in_tile && elem_valid && !elem_job_end;
    close_partial = in_tile && elem_valid && elem_job_end;
    data_take     = elem_valid && !elem_job_end &&
        (in_tile || (!busy[write_buffer] && item_in_ready && qtile_in_ready));
    end_take = elem_valid && elem_job_end && !in_tile && item_in_ready;
    elem_ready = data_take || end_take;
    tile_done = (in_tile && data_take && tile_beats == tile_last_beat) || close_partial;
  end

  assign item_push = (tile_open && data_take) || end_take;
  assign item_in = '{
          job_end: elem_job_end,
          buffer: write_buffer,
          ctx: elem_tag.ctx,
          base: elem_tag.pos[TOKEN_W-1:TILE_TOKEN_W]
      };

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
      end else if (tile_open && data_take) begin
        in_tile <= 1'b1;
        tile_last_beat <= beats_per_tile(ctx_state[elem_tag.ctx].job.head_dim) - 1'b1;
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
        out_of_range[buffer] <= '0;
      end else begin
        if (here && tile_open && data_take) begin
          busy[buffer] <= 1'b1;
          complete[buffer] <= 1'b0;
          written[buffer] <= CountWidth'(1);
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

  // Queue items for the sequencer
  sk_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(ItemDepth)
  ) u_item_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_push),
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
  assign item_base = item_head.base;

  // Queue tiles for the Q loader
  sk_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(ItemDepth)
  ) u_qtile_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tile_open && data_take),
      .in_ready (qtile_in_ready),
      .in_data  (elem_tag.ctx),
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
      .clk(clk),
      .write_enable(data_take),
      .write_address(AddressWidth'({write_buffer, elem_tag.token, elem_tag.slice[SliceWidth-1:0]})),
      .write_data(elem_data),
      .read_enable(read_enable),
      .read_address(AddressWidth'({read_buffer, read_token, read_slice})),
      .read_data(read_data)
  );

endmodule
