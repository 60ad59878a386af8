// Compress encoder

module sk_compress_encoder
  import sk_pkg::*;
#(
    parameter  int LANE_WORDS   = 10,
    parameter  int LENGTH_DEPTH = 16,
    parameter  int PLANE_DEPTH  = 4,
    localparam int StepsWidth   = 10
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,
    input  logic [StepsWidth-1:0] start_steps,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [    DATA_W-1:0] in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [    DATA_W-1:0] out_data,
    output logic                  out_last,
    output logic [   LINES_W-1:0] out_lines
);

  localparam int Lanes = SLICE_DIMS;
  localparam int WordBits = 32;
  localparam int GroupLanes = 16;
  localparam int Groups = Lanes / GroupLanes;
  localparam int GroupWidth = $clog2(Groups);
  localparam int LengthWidth = 5;
  localparam int LevelWidth = 7;
  localparam int LaneCountWidth = $clog2(LANE_WORDS + 1);
  localparam int LengthCountWidth = $clog2(LENGTH_DEPTH + 1);
  localparam int PlaneCountWidth = $clog2(PLANE_DEPTH + 1);
  localparam int PrefixWidth = $clog2(GroupLanes + 1);
  localparam logic [LevelWidth-1:0] StartLevel = 7'd64;
  localparam logic [LevelWidth-1:0] RequestLevel = 7'd72;

  // A word taken at step s can hold bits of elements up to s+10, so the lanes must run at
  // least 11 steps ahead of the scheduler without filling their queues.
  if (LANE_WORDS < 9 || LENGTH_DEPTH < 13) begin : g_depth_check
    $error("sk_compress_encoder needs LANE_WORDS >= 9 and LENGTH_DEPTH >= 13 to run ahead");
  end

  // Queue plane starts for the lanes and for the scheduler
  logic [     StepsWidth-1:0] front_steps;
  logic                       front_pop;
  logic [PlaneCountWidth-1:0] front_plane_count;
  logic                       emit_plane_valid;
  logic [     StepsWidth-1:0] emit_steps;
  logic                       emit_pop;
  // Starts are limited by the caller, so the queues' ready flags and the scheduler's count
  // serve only the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       front_plane_valid;
  logic                       front_in_ready;
  logic                       emit_in_ready;
  logic [PlaneCountWidth-1:0] emit_plane_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_fifo #(
      .WIDTH(StepsWidth),
      .DEPTH(PLANE_DEPTH)
  ) u_front_planes (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (start),
      .in_ready (front_in_ready),
      .in_data  (start_steps),
      .out_valid(front_plane_valid),
      .out_ready(front_pop),
      .out_data (front_steps),
      .count    (front_plane_count)
  );

  sk_fifo #(
      .WIDTH(StepsWidth),
      .DEPTH(PLANE_DEPTH)
  ) u_emit_planes (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (start),
      .in_ready (emit_in_ready),
      .in_data  (start_steps),
      .out_valid(emit_plane_valid),
      .out_ready(emit_pop),
      .out_data (emit_steps),
      .count    (emit_plane_count)
  );

  // Accept steps and follow them through the lane stages
  typedef struct packed {
    logic valid;
    logic flush;
    logic first;
    logic last;
    logic length;
  } capture_token_t;

  typedef struct packed {
    logic valid;
    logic flush;
    logic last;
    logic length;
  } code_token_t;

  logic                            accept;
  logic                            accept_last;
  logic           [StepsWidth-1:0] front_step;
  logic                            flush_pending;
  capture_token_t                  capture_token;
  code_token_t                     code_token;

  assign accept = in_valid && in_ready;
  assign accept_last = accept && front_step == front_steps - StepsWidth'(1);
  assign front_pop = accept_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_step <= '0;
      flush_pending <= 1'b0;
      capture_token <= '0;
      code_token <= '0;
    end else begin
      if (accept) begin
        front_step <= accept_last ? '0 : front_step + StepsWidth'(1);
      end
      flush_pending <= accept_last;
      // The scheduler uses the lengths of steps 0 to n-3 only
      capture_token <= '{
          valid: accept || flush_pending,
          flush: flush_pending,
          first: front_step == '0,
          last: accept_last,
          length: front_step + StepsWidth'(2) < front_steps
      };
      code_token <= '{
          valid: capture_token.valid,
          flush: capture_token.flush,
          last: capture_token.last,
          length: capture_token.length
      };
    end
  end

  // Encode every lane
  logic [   LengthWidth-1:0] lane_length    [Lanes];
  logic [         Lanes-1:0] lane_pop;
  logic [         Lanes-1:0] head_valid;
  logic [      WordBits-1:0] head_word      [Lanes];
  logic [         Lanes-1:0] head_last;
  logic [LaneCountWidth-1:0] lane_count_next[Lanes];
  // Lane counts serve only the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LaneCountWidth-1:0] lane_count     [Lanes];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    sk_compress_lane #(
        .WORD_DEPTH(LANE_WORDS)
    ) u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .capture      (accept),
        .capture_first(front_step == '0),
        .element      (in_data[BF16_W*lane+:BF16_W]),
        .code_step    (capture_token.valid && !capture_token.flush),
        .code_first   (capture_token.first),
        .pack_step    (code_token.valid && !code_token.flush),
        .pack_last    (code_token.last),
        .pack_flush   (code_token.valid && code_token.flush),
        .length       (lane_length[lane]),
        .pop          (lane_pop[lane]),
        .head_valid   (head_valid[lane]),
        .head_word    (head_word[lane]),
        .head_last    (head_last[lane]),
        .count        (lane_count[lane]),
        .count_next   (lane_count_next[lane])
    );
  end

  // Queue code lengths for the scheduler
  logic                                         length_push;
  logic [           Lanes-1:0][LengthWidth-1:0] length_in;
  logic                                         length_valid;
  logic                                         length_pop;
  logic [           Lanes-1:0][LengthWidth-1:0] length_head;
  logic [LengthCountWidth-1:0]                  length_count;
  // Pushes are limited by the input ready flag, so the FIFO's own ready is only checked.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         length_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign length_push = code_token.valid && !code_token.flush && code_token.length;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      length_in[lane] = lane_length[lane];
    end
  end

  sk_fifo #(
      .WIDTH(Lanes * LengthWidth),
      .DEPTH(LENGTH_DEPTH)
  ) u_length_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (length_push),
      .in_ready (length_in_ready),
      .in_data  (length_in),
      .out_valid(length_valid),
      .out_ready(length_pop),
      .out_data (length_head),
      .count    (length_count)
  );

  // Offer input only with room for every step already in the lane stages
  logic [                1:0] tokens_next;
  logic [          Lanes-1:0] lane_room;
  logic                       length_room;
  logic [PlaneCountWidth-1:0] front_plane_count_next;

  assign tokens_next = 2'(accept || flush_pending) + 2'(capture_token.valid);
  assign front_plane_count_next = front_plane_count + PlaneCountWidth'(start) -
      PlaneCountWidth'(front_pop);

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_room[lane] = (LaneCountWidth + 1)'(lane_count_next[lane]) +
          (LaneCountWidth + 1)'(tokens_next) < (LaneCountWidth + 1)'(LANE_WORDS);
    end
  end

  assign length_room = (LengthCountWidth + 1)'(length_count) + (LengthCountWidth + 1)'(length_push)
      - (LengthCountWidth + 1)'(length_pop) + (LengthCountWidth + 1)'(tokens_next) <
      (LengthCountWidth + 1)'(LENGTH_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_ready <= 1'b0;
    end else begin
      in_ready <= !accept_last && front_plane_count_next != '0 && &lane_room && length_room;
    end
  end

  // Hold the scheduler's view of every lane's decoder
  // A level is L + 32r, the bits a decoder lane holds once it has taken its word of the step.
  // Word steps 0 and 1 are the two opening rounds, word step w from 2 on is decoder step w-1.
  logic [ StepsWidth-1:0]                  word_step;
  logic [ GroupWidth-1:0]                  group;
  logic [ LevelWidth-1:0]                  level       [     Lanes];
  logic [      Lanes-1:0]                  exhausted;
  logic                                    emit_go;

  // Take the group's words in lane order
  // A lane whose last word is gone sends zeros, because a decoder keeps requesting.
  logic [ GroupLanes-1:0]                  requests;
  logic [ GroupLanes-1:0]                  needs;
  logic [ GroupLanes-1:0]                  lane_ready;
  logic [   WordBits-1:0]                  group_word  [GroupLanes];
  logic [ GroupLanes-1:0][PrefixWidth-1:0] prefix;
  logic [PrefixWidth-1:0]                  total;
  logic                                    rounds;
  logic                                    final_group;
  logic                                    emit_fire;

  assign rounds = word_step < StepsWidth'(2);
  assign final_group = group == GroupWidth'(Groups - 1) && word_step == emit_steps - StepsWidth'(1);

  always_comb begin
    for (int index = 0; index < GroupLanes; index++) begin
      logic [$clog2(Lanes)-1:0] lane;
      lane = {group, $clog2(GroupLanes)'(index)};
      requests[index] = rounds || level[lane] < RequestLevel;
      needs[index] = requests[index] && !exhausted[lane];
      lane_ready[index] = !needs[index] || head_valid[lane];
      group_word[index] = needs[index] ? head_word[lane] : '0;
    end
  end

  assign emit_fire  = emit_go && emit_plane_valid && &lane_ready && (rounds || length_valid);
  assign length_pop = emit_fire && !rounds && group == GroupWidth'(Groups - 1);
  assign emit_pop   = emit_fire && final_group;

  always_comb begin
    lane_pop = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (GroupWidth'(lane / GroupLanes) == group) begin
        lane_pop[lane] = emit_fire && needs[lane%GroupLanes];
      end
    end
  end

  sk_prefix_count #(
      .WIDTH(GroupLanes)
  ) u_prefix (
      .bits  (requests),
      .prefix(prefix),
      .total (total)
  );

  logic [GroupLanes-1:0][WordBits-1:0] compact;

  always_comb begin
    for (int slot = 0; slot < GroupLanes; slot++) begin
      compact[slot] = '0;
      for (int index = slot; index < GroupLanes; index++) begin
        if (requests[index] && 32'(prefix[index]) == slot) begin
          compact[slot] = compact[slot] | group_word[index];
        end
      end
    end
  end

  // Follow each lane's level, word by word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_step <= '0;
      group <= '0;
      exhausted <= '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        level[lane] <= StartLevel;
      end
    end else if (emit_fire) begin
      group <= group + 1'b1;
      if (group == GroupWidth'(Groups - 1)) begin
        word_step <= final_group ? '0 : word_step + StepsWidth'(1);
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        if (GroupWidth'(lane / GroupLanes) == group) begin
          if (!rounds) begin
            level[lane] <= level[lane] - LevelWidth'(length_head[lane]) +
                (requests[lane%GroupLanes] ? LevelWidth'(WordBits) : '0);
          end
          if (needs[lane%GroupLanes] && head_last[lane]) begin
            exhausted[lane] <= 1'b1;
          end
        end
      end
      if (final_group) begin
        exhausted <= '0;
        for (int lane = 0; lane < Lanes; lane++) begin
          level[lane] <= StartLevel;
        end
      end
    end
  end

  // Pack words into beats
  sk_compress_pack u_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit_fire),
      .in_words (compact),
      .in_total (total),
      .in_final (final_group),
      .go       (emit_go),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .out_last (out_last),
      .out_lines(out_lines)
  );

endmodule
