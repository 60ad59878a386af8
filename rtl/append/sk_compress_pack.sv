// Compress stream packer

module sk_compress_pack
  import sk_pkg::*;
#(
    localparam int GroupLanes = 16,
    localparam int WordBits   = 32,
    localparam int TotalWidth = $clog2(GroupLanes + 1)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                in_valid,
    input  logic [GroupLanes-1:0][WordBits-1:0] in_words,
    input  logic [TotalWidth-1:0]               in_total,
    input  logic                                in_final,
    output logic                                go,
    output logic                                out_valid,
    input  logic                                out_ready,
    output logic [    DATA_W-1:0]               out_data,
    output logic                                out_last,
    output logic [   LINES_W-1:0]               out_lines
);

  localparam int BeatWords = DATA_W / WordBits;
  localparam int HeldWords = 2 * BeatWords;
  localparam int HeldWidth = $clog2(HeldWords + 1);
  localparam int OutDepth = 6;
  localparam int OutCountWidth = $clog2(OutDepth + 1);

  if (GroupLanes != BeatWords) begin : g_group_check
    $error("sk_compress_pack expects one lane group per beat");
  end

  typedef struct packed {
    logic               last;
    logic [LINES_W-1:0] lines;
    logic [DATA_W-1:0]  data;
  } beat_t;

  // Register the group's words
  logic                                group_valid;
  logic [GroupLanes-1:0][WordBits-1:0] group_words;
  logic [TotalWidth-1:0]               group_total;
  logic                                group_final;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
    end else begin
      group_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      group_words <= in_words;
      group_total <= in_total;
      group_final <= in_final;
    end
  end

  // Append the words behind the held ones
  logic [ WordBits-1:0] held           [HeldWords];
  logic [HeldWidth-1:0] held_count;
  logic [ WordBits-1:0] appended       [HeldWords];
  logic [HeldWidth-1:0] appended_count;
  logic [  LINES_W-1:0] plane_lines;

  always_comb begin
    for (int slot = 0; slot < HeldWords; slot++) begin
      appended[slot] = held[slot];
      for (int index = 0; index < GroupLanes; index++) begin
        if (32'(held_count) + index == slot) begin
          appended[slot] = held[slot] | group_words[index];
        end
      end
    end
  end

  assign appended_count = held_count + HeldWidth'(group_total);

  // Emit full beats, keeping one word back until the plane ends so its last beat is known
  logic [DATA_W-1:0] low_beat;
  logic [DATA_W-1:0] high_beat;
  logic [1:0] push_count;
  beat_t push_first;
  beat_t push_second;

  always_comb begin
    for (int word = 0; word < BeatWords; word++) begin
      low_beat[word*WordBits+:WordBits]  = appended[word];
      high_beat[word*WordBits+:WordBits] = appended[BeatWords+word];
    end
  end

  always_comb begin
    push_count  = '0;
    push_first  = '{last: 1'b0, lines: plane_lines + LINES_W'(1), data: low_beat};
    push_second = '{last: 1'b1, lines: plane_lines + LINES_W'(2), data: high_beat};
    if (group_valid && group_final) begin
      push_count = appended_count > HeldWidth'(BeatWords) ? 2'd2 : 2'd1;
      push_first.last = push_count == 2'd1;
    end else if (group_valid && appended_count > HeldWidth'(BeatWords)) begin
      push_count = 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count  <= '0;
      plane_lines <= '0;
    end else if (group_valid && group_final) begin
      held_count  <= '0;
      plane_lines <= '0;
    end else if (group_valid && push_count != '0) begin
      held_count  <= appended_count - HeldWidth'(BeatWords);
      plane_lines <= plane_lines + LINES_W'(1);
    end else if (group_valid) begin
      held_count <= appended_count;
    end
  end

  // Words past the count stay zero, so appending is a plain OR
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < HeldWords; slot++) begin
        held[slot] <= '0;
      end
    end else if (group_valid && group_final) begin
      for (int slot = 0; slot < HeldWords; slot++) begin
        held[slot] <= '0;
      end
    end else if (group_valid && push_count != '0) begin
      for (int slot = 0; slot < HeldWords; slot++) begin
        held[slot] <= slot < BeatWords ? appended[BeatWords+slot] : '0;
      end
    end else if (group_valid) begin
      held <= appended;
    end
  end

  // Queue beats
  beat_t out_head;
  logic [OutCountWidth-1:0] out_count;
  logic out_take;

  sk_compress_out_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_count (push_count),
      .push_first (push_first),
      .push_second(push_second),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_data   (out_head),
      .count      (out_count)
  );

  assign out_data  = out_head.data;
  assign out_last  = out_head.last;
  assign out_lines = out_head.lines;
  assign out_take  = out_valid && out_ready;

  // Accept a group only with room for two beats behind every group in flight
  logic [OutCountWidth+1:0] committed_next;

  assign committed_next = (OutCountWidth + 2)'(out_count) + (OutCountWidth + 2)'(push_count) -
      (OutCountWidth + 2)'(out_take) + (OutCountWidth + 2)'({in_valid, 1'b0});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      go <= 1'b0;
    end else begin
      go <= committed_next + (OutCountWidth + 2)'(2) <= (OutCountWidth + 2)'(OutDepth);
    end
  end

endmodule
