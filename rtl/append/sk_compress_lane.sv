// Compress encoder lane

module sk_compress_lane #(
    parameter  int WORD_DEPTH = 10,
    localparam int WordBits   = 32,
    localparam int CountWidth = $clog2(WORD_DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  capture,
    input  logic                  capture_first,
    input  logic [          15:0] element,
    input  logic                  code_step,
    input  logic                  code_first,
    input  logic                  pack_step,
    input  logic                  pack_last,
    input  logic                  pack_flush,
    output logic [           4:0] length,
    input  logic                  pop,
    output logic                  head_valid,
    output logic [  WordBits-1:0] head_word,
    output logic                  head_last,
    output logic [CountWidth-1:0] count,
    output logic [CountWidth-1:0] count_next
);

  localparam int CodeBits = 24;
  localparam int PackBits = CodeBits + WordBits;
  localparam int SumWidth = 16;
  localparam int SumCountWidth = 7;
  localparam logic [SumWidth-1:0] StartSum = 16'd4;
  localparam logic [SumCountWidth-1:0] StartCount = 7'd1;
  localparam logic [2:0] StartParameter = 3'd2;
  localparam logic [7:0] StartExponent = 8'd127;

  // Map the exponent delta
  logic [7:0] previous_exponent;
  logic [7:0] exponent;
  logic [7:0] delta;
  logic [7:0] mapped;
  logic [7:0] raw;

  assign exponent = element[14:7];
  assign delta = exponent - (capture_first ? StartExponent : previous_exponent);

  always_ff @(posedge clk) begin
    if (capture) begin
      previous_exponent <= exponent;
      mapped <= {delta[6:0], 1'b0} ^ {8{delta[7]}};
      raw <= {element[15], element[6:0]};
    end
  end

  // Build the code with the parameter from two steps back
  logic [2:0] parameter_k;
  logic [SumWidth-1:0] sum;
  logic [SumCountWidth-1:0] sum_count;
  logic [2:0] parameter_use;
  logic [SumWidth-1:0] sum_use;
  logic [SumCountWidth-1:0] sum_count_use;
  logic [7:0] quotient;
  logic escape;
  logic [2:0] ones;
  logic [15:0] tail;
  logic [CodeBits-1:0] rice_code;
  logic [CodeBits-1:0] code;

  assign parameter_use = code_first ? StartParameter : parameter_k;
  assign sum_use = code_first ? StartSum : sum;
  assign sum_count_use = code_first ? StartCount : sum_count;

  assign quotient = mapped >> parameter_use;
  assign escape = quotient[7:3] != '0;
  assign ones = quotient[2:0];
  assign tail = {8'(mapped & ((8'd1 << parameter_use) - 8'd1)), raw} << (4'd8 - 4'(parameter_use));
  assign rice_code = ~({CodeBits{1'b1}} >> ones) | ({tail, 8'd0} >> (5'(ones) + 5'd1));

  logic [2:0] parameter_next;
  logic [SumWidth-1:0] sum_next;
  logic [SumCountWidth-1:0] sum_count_next;

  sk_rice_sums #(
      .MAPPED_WIDTH(8)
  ) u_sums (
      .sum        (sum_use),
      .count      (sum_count_use),
      .mapped     (mapped),
      .parameter_k(parameter_next),
      .sum_next   (sum_next),
      .count_next (sum_count_next)
  );

  always_ff @(posedge clk) begin
    if (code_step) begin
      code <= escape ? {8'hFF, mapped, raw} : rice_code;
      length <= escape ? 5'd24 : 5'(ones) + 5'(parameter_use) + 5'd9;
      parameter_k <= parameter_next;
      sum <= sum_next;
      sum_count <= sum_count_next;
    end
  end

  // Pack codes into words, most significant bit first
  logic [PackBits-1:0] packed_bits;
  logic [         5:0] packed_count;
  logic [PackBits-1:0] merged;
  logic [         5:0] merged_count;
  logic                push;
  logic [WordBits-1:0] push_word;
  logic                push_last;

  assign merged = packed_bits | ({code, WordBits'(0)} >> packed_count);
  assign merged_count = packed_count + 6'(length);

  always_comb begin
    push = 1'b0;
    push_word = merged[PackBits-1-:WordBits];
    push_last = 1'b0;
    if (pack_flush) begin
      push = packed_count != '0;
      push_word = packed_bits[PackBits-1-:WordBits];
      push_last = 1'b1;
    end else if (pack_step) begin
      push = merged_count >= 6'(WordBits);
      push_last = pack_last && merged_count == 6'(WordBits);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packed_bits  <= '0;
      packed_count <= '0;
    end else if (pack_flush) begin
      packed_bits  <= '0;
      packed_count <= '0;
    end else if (pack_step && push) begin
      packed_bits  <= merged << WordBits;
      packed_count <= merged_count - 6'(WordBits);
    end else if (pack_step) begin
      packed_bits  <= merged;
      packed_count <= merged_count;
    end
  end

  // Queue finished words
  // Pushes are limited by the encoder's room flag, so the FIFO's own ready is only checked.
  /* verilator lint_off UNUSEDSIGNAL */
  logic word_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_fifo #(
      .WIDTH(WordBits + 1),
      .DEPTH(WORD_DEPTH)
  ) u_word_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (word_in_ready),
      .in_data  ({push_last, push_word}),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data ({head_last, head_word}),
      .count    (count)
  );

  assign count_next = count + CountWidth'(push) - CountWidth'(pop && head_valid);

endmodule
