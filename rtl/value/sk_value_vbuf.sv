// Value array V tile buffer with transpose

module sk_value_vbuf
  import sk_pkg::*;
#(
    parameter  int MAX_HEAD_DIM = 256,
    localparam int MaxSlices    = MAX_HEAD_DIM / SLICE_DIMS,
    localparam int SliceWidth   = $clog2(MaxSlices),
    localparam int PairWidth    = $clog2(SLICE_DIMS / 2),
    localparam int CountWidth   = $clog2(TILE_TOKENS * MaxSlices + 1),
    localparam int BaseWidth    = TOKEN_W - TILE_TOKEN_W
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  sk_ctx_t                        ctx_state     [CONTEXTS],
    // Element stream
    input  logic                           elem_valid,
    output logic                           elem_ready,
    input  logic         [     DATA_W-1:0] elem_data,
    input  sk_elem_tag_t                   elem_tag,
    input  logic                           elem_job_end,
    // Tile and job-end items in arrival order
    output logic                           item_valid,
    input  logic                           item_pop,
    output logic                           item_job_end,
    output logic                           item_buffer,
    output logic         [      CTX_W-1:0] item_ctx,
    // Fill state per buffer
    output logic         [ CountWidth-1:0] written       [       2],
    output logic         [            1:0] complete,
    output logic         [  BaseWidth-1:0] tile_base     [       2],
    output logic         [TILE_TOKENS-1:0] out_of_range  [       2],
    input  logic                           release_valid,
    input  logic                           release_buffer,
    // Two dims of all 16 tokens, two cycles after the read
    input  logic                           read_enable,
    input  logic                           read_buffer,
    input  logic         [ SliceWidth-1:0] read_slice,
    input  logic         [  PairWidth-1:0] read_pair,
    output logic         [     DATA_W-1:0] read_data
);

  localparam int ItemDepth = 4;
  localparam int PairBits = 2 * BF16_W;
  localparam int AddressWidth = 1 + SliceWidth + PairWidth;

  typedef struct packed {
    logic             job_end;
    logic             buffer;
    logic [CTX_W-1:0] ctx;
  } item_t;

  logic [1:0] busy;
  logic write_buffer;
  logic in_tile;
  logic [CountWidth-1:0] tile_beats;
  logic [CountWidth-1:0] tile_last_beat;
  logic item_in_ready;
  logic tile_open;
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

  function automatic logic [CountWidth-1:0] beats_per_tile(sk_head_dim_e code);
    return CountWidth'(TILE_TOKENS * head_dim_elems(code) / SLICE_DIMS);
  endfunction

  // Accept a beat
  // A job end inside a tile closes the tile first, as in the K buffer.
  always_comb begin
    tile_open = !in_tile && elem_valid && !elem_job_end;
    close_partial = in_tile && elem_valid && elem_job_end;
    data_take = elem_valid && !elem_job_end && (in_tile || (!busy[write_buffer] && item_in_ready));
    end_take = elem_valid && elem_job_end && !in_tile && item_in_ready;
    elem_ready = data_take || end_take;
    tile_done = (in_tile && data_take && tile_beats == tile_last_beat) || close_partial;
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
      end else if (tile_open && data_take) begin
        in_tile <= 1'b1;
        tile_last_beat <= beats_per_tile(ctx_state[elem_tag.ctx].job.head_dim) - 1'b1;
      end
      if (data_take) begin
        tile_beats <= in_tile ? tile_beats + 1'b1 : CountWidth'(1);
      end
    end
  end

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    logic here;

    assign here = write_buffer == 1'(buffer);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy[buffer] <= 1'b0;
        complete[buffer] <= 1'b0;
        written[buffer] <= '0;
        tile_base[buffer] <= '0;
        out_of_range[buffer] <= '0;
      end else begin
        if (here && tile_open && data_take) begin
          busy[buffer] <= 1'b1;
          complete[buffer] <= 1'b0;
          written[buffer] <= CountWidth'(1);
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

  // Queue items
  sk_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(ItemDepth)
  ) u_item_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ((tile_open && data_take) || end_take),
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

  // Store pairs in transposing banks
  // Pair j of token t is kept in bank (t + j) mod 16 at address (slice, j), so
  // a beat writes every bank once and a read of pair j hits every bank at one
  // address.
  logic [PairBits-1:0] bank_data[TILE_TOKENS];
  logic [PairWidth-1:0] data_rotate;

  for (genvar bank = 0; bank < TILE_TOKENS; bank++) begin : g_bank
    logic [PairWidth-1:0] write_pair;

    assign write_pair = PairWidth'(bank) - PairWidth'(elem_tag.token);

    sk_ram_1r1w #(
        .DEPTH(2 * MaxSlices * TILE_TOKENS),
        .WIDTH(PairBits)
    ) u_bank (
        .clk          (clk),
        .write_enable (data_take),
        .write_address(AddressWidth'({write_buffer, elem_tag.slice[SliceWidth-1:0], write_pair})),
        .write_data   (elem_data[32'(write_pair)*PairBits+:PairBits]),
        .read_enable  (read_enable),
        .read_address (AddressWidth'({read_buffer, read_slice, read_pair})),
        .read_data    (bank_data[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (read_enable) begin
      data_rotate <= read_pair;
    end
  end

  // Rotate into token order
  always_ff @(posedge clk) begin
    for (int token = 0; token < TILE_TOKENS; token++) begin
      read_data[token*PairBits+:PairBits] <= bank_data[PairWidth'(token)+data_rotate];
    end
  end

endmodule
