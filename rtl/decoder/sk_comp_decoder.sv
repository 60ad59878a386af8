// Compressed plane decoder

module sk_comp_decoder
  import sk_pkg::*;
#(
    parameter  int WORD_DEPTH  = 8,
    parameter  int PLANE_DEPTH = WORD_DEPTH + 2,
    localparam int StepsWidth  = 10
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,
    input  logic [StepsWidth-1:0] start_steps,
    input  logic [   LINES_W-1:0] start_lines,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [    DATA_W-1:0] in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [    DATA_W-1:0] out_data,
    output logic                  out_last,
    output logic                  error
);

  localparam int Lanes = SLICE_DIMS;
  localparam int WordBits = 32;
  localparam int BeatWords = DATA_W / WordBits;
  localparam int ViewBeats = 4;
  localparam int WindowWords = ViewBeats * BeatWords;
  localparam int BeatCountWidth = $clog2(WORD_DEPTH + 1);
  localparam int HeldWidth = BeatCountWidth + 4;
  localparam int PopWidth = $clog2(ViewBeats + 1);
  localparam int PrefixWidth = $clog2(Lanes + 1);
  localparam int AheadWidth = 7;
  localparam int OutDepth = 4;
  localparam int OutCountWidth = $clog2(OutDepth + 1);
  localparam int LevelWidth = 7;

  if (WORD_DEPTH < 8) begin : g_depth_check
    $error("sk_comp_decoder WORD_DEPTH must be at least 8");
  end

  typedef struct packed {
    logic [StepsWidth-1:0] steps;
    logic [LINES_W-1:0]    lines;
  } plane_t;

  typedef struct packed {
    logic              error;
    logic              last;
    logic [DATA_W-1:0] data;
  } out_t;

  // Queue plane starts
  // A plane started at its first beat keeps that beat in the word FIFO until its load pops the
  // queue, so WORD_DEPTH entries cover that use. The two spare entries are for planes of zero
  // lines, which have no beat.
  plane_t plane_in;
  plane_t plane_head;
  logic plane_valid;
  logic plane_pop;
  // Starts are limited by the caller, so the queue's ready and count serve only the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic plane_in_ready;
  logic [$clog2(PLANE_DEPTH+1)-1:0] plane_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign plane_in = '{steps: start_steps, lines: start_lines};

  sk_fifo #(
      .WIDTH($bits(plane_t)),
      .DEPTH(PLANE_DEPTH)
  ) u_plane_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (start),
      .in_ready (plane_in_ready),
      .in_data  (plane_in),
      .out_valid(plane_valid),
      .out_ready(plane_pop),
      .out_data (plane_head),
      .count    (plane_count)
  );

  // Buffer stream beats
  logic [     ViewBeats-1:0][DATA_W-1:0] view;
  logic [BeatCountWidth-1:0]             beat_count;
  logic [      PopWidth-1:0]             beat_pop;

  sk_comp_word_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(WORD_DEPTH),
      .VIEW (ViewBeats)
  ) u_word_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data (in_data),
      .view    (view),
      .count   (beat_count),
      .pop     (beat_pop)
  );

  // Split the view into words
  logic [WordBits-1:0] window[WindowWords];

  for (genvar beat = 0; beat < ViewBeats; beat++) begin : g_window
    for (genvar word = 0; word < BeatWords; word++) begin : g_word
      assign window[beat*BeatWords+word] = view[beat][word*WordBits+:WordBits];
    end
  end

  // Hold routing and decode state
  logic                  route_active;
  logic [StepsWidth-1:0] route_step;
  logic [StepsWidth-1:0] route_last;
  logic [   LINES_W-1:0] lines_left;
  logic [           3:0] offset;
  logic                  route_error;
  logic                  draining;
  logic                  decode_valid;
  logic                  decode_last;
  logic                  decode_error;
  logic                  advance;

  logic [     Lanes-1:0] lane_request;
  // Lane levels serve only the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     Lanes-1:0] lane_pending;
  logic [LevelWidth-1:0] lane_level   [Lanes];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    DATA_W-1:0] elements;

  // Align the window to the next unread word
  logic [  WordBits-1:0] aligned      [Lanes];

  always_comb begin
    for (int index = 0; index < Lanes; index++) begin
      aligned[index] = window[32'(offset)+index];
    end
  end

  // Count the requests of the next step in lane order
  logic final_step;
  logic [Lanes-1:0] requests;
  logic [Lanes-1:0][PrefixWidth-1:0] prefix;
  logic [PrefixWidth-1:0] total;

  assign final_step = route_step == route_last;
  assign requests   = final_step ? '0 : lane_request;

  sk_prefix_count #(
      .WIDTH(Lanes)
  ) u_prefix (
      .bits  (requests),
      .prefix(prefix),
      .total (total)
  );

  // Route words, with zeros past the plane's last line
  logic [AheadWidth-1:0] words_ahead;
  logic [  WordBits-1:0] routed      [Lanes];

  always_comb begin
    if (lines_left >= LINES_W'(3)) begin
      words_ahead = AheadWidth'(3 * BeatWords) - AheadWidth'(offset);
    end else begin
      words_ahead = AheadWidth'({lines_left[1:0], 4'd0}) - AheadWidth'(offset);
    end
  end

  // Select with an AND-OR tree, because exactly one index matches each lane's prefix
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      routed[lane] = '0;
      for (int index = 0; index <= lane; index++) begin
        routed[lane] = routed[lane] | (32'(prefix[lane]) == index ? aligned[index] : '0);
      end
      if (AheadWidth'(prefix[lane]) >= words_ahead) begin
        routed[lane] = '0;
      end
    end
  end

  // Account the step's words against the beats and the plane length
  logic [AheadWidth-1:0] consumed;
  logic                  overrun;
  logic [  PopWidth-1:0] route_pops;
  logic                  words_ready;
  logic [ HeldWidth-1:0] words_held;

  assign consumed = AheadWidth'(offset) + AheadWidth'(total);
  assign overrun = lines_left < LINES_W'(3) && consumed > AheadWidth'({lines_left[1:0], 4'd0});
  assign words_held = {beat_count, 4'd0} - HeldWidth'(offset);

  // The last step takes no word and releases the partly used beat, so the next plane starts
  // on a fresh beat.
  always_comb begin
    if (final_step) begin
      route_pops = PopWidth'(offset != '0);
    end else if (overrun) begin
      route_pops = PopWidth'(lines_left[1:0]);
    end else begin
      route_pops = PopWidth'(consumed[AheadWidth-1:4]);
    end
  end

  // Wait for a full step of 32 words unless the plane's remaining lines are all held, because
  // the exact need is known only after the prefix count.
  assign words_ready = final_step || lines_left <= LINES_W'(beat_count) ||
      words_held >= HeldWidth'(WordBits);

  // Load a plane's first two words per lane
  logic [           2:0] load_pops;
  logic [AheadWidth-1:0] load_limit;
  logic                  load_ready;
  logic [2*WordBits-1:0] load_bits  [Lanes];

  assign load_pops = plane_head.lines >= LINES_W'(ViewBeats) ? 3'(ViewBeats) : 3'(plane_head.lines);
  assign load_limit = {load_pops, 4'd0};
  assign load_ready = plane_valid && !route_active && !draining &&
      BeatCountWidth'(load_pops) <= beat_count;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      load_bits[lane][2*WordBits-1:WordBits] = AheadWidth'(lane) < load_limit ? window[lane] : '0;
      load_bits[lane][WordBits-1:0] = AheadWidth'(Lanes + lane) < load_limit ?
          window[Lanes+lane] : '0;
    end
  end

  // Drop the lines a plane did not use
  logic [2:0] drain_pops;

  always_comb begin
    drain_pops = 3'(ViewBeats);
    if (lines_left < LINES_W'(drain_pops)) begin
      drain_pops = 3'(lines_left);
    end
    if (beat_count < BeatCountWidth'(drain_pops)) begin
      drain_pops = 3'(beat_count);
    end
  end

  // Fire the stages
  // Routing step s always runs with the decode of step s-1 of the same plane, because its
  // requests come from that step's levels.
  logic pair_fire;
  logic solo_fire;
  logic load_fire;
  logic decode_fire;

  assign pair_fire   = advance && route_active && words_ready;
  assign solo_fire   = advance && !route_active && decode_valid;
  assign load_fire   = advance && load_ready;
  assign decode_fire = pair_fire || solo_fire;
  assign plane_pop   = load_fire;

  always_comb begin
    if (load_fire) begin
      beat_pop = PopWidth'(load_pops);
    end else if (pair_fire) begin
      beat_pop = route_pops;
    end else if (draining) begin
      beat_pop = PopWidth'(drain_pops);
    end else begin
      beat_pop = '0;
    end
  end

  // Advance the routing state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      route_active <= 1'b0;
      route_step <= '0;
      route_last <= '0;
      lines_left <= '0;
      offset <= '0;
      route_error <= 1'b0;
      draining <= 1'b0;
    end else if (load_fire) begin
      route_active <= 1'b1;
      route_step <= StepsWidth'(1);
      route_last <= plane_head.steps - StepsWidth'(1);
      lines_left <= plane_head.lines - LINES_W'(load_pops);
      offset <= '0;
      route_error <= plane_head.lines < LINES_W'(ViewBeats);
    end else if (pair_fire) begin
      route_step <= route_step + StepsWidth'(1);
      lines_left <= lines_left - LINES_W'(route_pops);
      offset <= (final_step || overrun) ? '0 : consumed[3:0];
      route_error <= route_error || overrun;
      if (final_step) begin
        route_active <= 1'b0;
        draining <= lines_left != LINES_W'(route_pops);
      end
    end else if (draining) begin
      lines_left <= lines_left - LINES_W'(drain_pops);
      draining   <= lines_left != LINES_W'(drain_pops);
    end
  end

  // Advance the decode state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_valid <= 1'b0;
      decode_last  <= 1'b0;
      decode_error <= 1'b0;
    end else if (load_fire) begin
      decode_valid <= 1'b1;
      decode_last  <= 1'b0;
      decode_error <= 1'b0;
    end else if (pair_fire) begin
      decode_valid <= 1'b1;
      decode_last  <= final_step;
      decode_error <= route_error;
    end else if (solo_fire) begin
      decode_valid <= 1'b0;
    end
  end

  // Decode every lane
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    sk_comp_lane u_lane (
        .clk          (clk),
        .load         (load_fire),
        .load_bits    (load_bits[lane]),
        .step         (decode_fire),
        .route        (pair_fire),
        .route_request(requests[lane]),
        .route_word   (routed[lane]),
        .request      (lane_request[lane]),
        .element      (elements[BF16_W*lane+:BF16_W]),
        .level        (lane_level[lane]),
        .pending      (lane_pending[lane])
    );
  end

  // Register the step's elements
  logic stage_valid;
  out_t stage;
  out_t out_head;
  logic [OutCountWidth-1:0] out_count;
  logic out_take;
  // The advance flag keeps the output FIFO from overflowing, so its ready is only checked.
  /* verilator lint_off UNUSEDSIGNAL */
  logic stage_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= decode_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (decode_fire) begin
      stage <= '{error: decode_error, last: decode_last, data: elements};
    end
  end

  sk_fifo #(
      .WIDTH($bits(out_t)),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid),
      .in_ready (stage_ready),
      .in_data  (stage),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_head),
      .count    (out_count)
  );

  assign out_data = out_head.data;
  assign out_last = out_head.last;
  assign out_take = out_valid && out_ready;

  // Stall everything while the output could overflow
  logic [OutCountWidth:0] occupancy_next;

  assign occupancy_next = (OutCountWidth + 1)'(out_count) + (OutCountWidth + 1)'(stage_valid) -
      (OutCountWidth + 1)'(out_take) + (OutCountWidth + 1)'(decode_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance <= 1'b0;
    end else begin
      advance <= occupancy_next < (OutCountWidth + 1)'(OutDepth);
    end
  end

  // Flag a plane that needed words beyond its lines
  // The pulse follows the plane's last beat, so it cannot be taken for a plane queued behind.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error <= 1'b0;
    end else begin
      error <= out_take && out_head.last && out_head.error;
    end
  end

endmodule
