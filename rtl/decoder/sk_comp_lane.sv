// Compressed plane lane decoder

module sk_comp_lane #(
    localparam int WordBits   = 32,
    localparam int HeldBits   = 85,
    localparam int LevelWidth = 7
) (
    input  logic                  clk,
    input  logic                  load,
    input  logic [2*WordBits-1:0] load_bits,
    input  logic                  step,
    input  logic                  route,
    input  logic                  route_request,
    input  logic [  WordBits-1:0] route_word,
    output logic                  request,
    output logic [          15:0] element,
    output logic [LevelWidth-1:0] level,
    output logic                  pending
);

  localparam int PeekBits = 24;
  localparam int MaxPendingLevel = 62;
  localparam int MergeBits = MaxPendingLevel + WordBits;
  localparam int SumWidth = 16;
  localparam int CountWidth = 7;
  localparam int MappedWidth = 10;
  localparam logic [LevelWidth-1:0] RequestLevel = 7'd72;
  localparam logic [LevelWidth-1:0] StartLevel = 7'd64;
  localparam logic [SumWidth-1:0] StartSum = 16'd4;
  localparam logic [CountWidth-1:0] StartCount = 7'd1;
  localparam logic [2:0] StartParameter = 3'd2;
  localparam logic [7:0] StartExponent = 8'd127;

  logic [  HeldBits-1:0] held;
  logic [  WordBits-1:0] word;
  logic [           2:0] parameter_k;
  logic [  SumWidth-1:0] sum;
  logic [CountWidth-1:0] sum_count;
  logic [           7:0] exponent;

  // Request the next word a step ahead, assuming the longest code
  assign request = pending ? level < RequestLevel - 7'(WordBits) : level < RequestLevel;

  // Parse the code at the read position
  // A lane holds at least 24 bits at every step start, so the code comes from the held bits
  // alone and the step's word only joins the shift below.
  logic [PeekBits-1:0] peek;
  logic [3:0] ones;
  logic escape;
  logic [4:0] code_length;
  logic [4:0] length;
  logic [7:0] after_unary;
  logic [7:0] remainder;
  logic [MappedWidth-1:0] mapped;
  logic [7:0] raw;

  assign peek = held[HeldBits-1-:PeekBits];

  always_comb begin
    ones = 4'd8;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (!peek[PeekBits-1-bit_index] && ones == 4'd8) begin
        ones = 4'(bit_index);
      end
    end
  end

  assign escape = ones[3];
  assign code_length = escape ? 5'd16 : 5'(ones) + 5'd1 + 5'(parameter_k);
  assign length = code_length + 5'd8;

  // Extract the remainder after the unary part, and the raw byte after the code
  assign after_unary = 8'(peek >> (4'd15 - ones));
  assign remainder = after_unary >> (4'd8 - 4'(parameter_k));
  assign mapped = escape ? MappedWidth'(peek[15:8]) :
      (MappedWidth'(ones) << parameter_k) | MappedWidth'(remainder);
  assign raw = 8'(peek >> (5'd16 - code_length));

  // Rebuild the exponent from the delta
  logic [7:0] delta;
  logic [7:0] exponent_next;

  assign delta = mapped[0] ? ~mapped[8:1] : mapped[8:1];
  assign exponent_next = exponent + delta;
  assign element = {raw[7], exponent_next, raw[6:0]};

  // Update the running sums
  // A corrupt stream can give M up to 1023, and 4 + 64 x 1023 still fits the 16-bit sum. The
  // parameter is compared a cycle after the sums it uses.
  logic [  SumWidth-1:0] sum_next;
  logic [CountWidth-1:0] sum_count_next;
  logic [           2:0] parameter_next;

  sk_rice_sums #(
      .MAPPED_WIDTH(MappedWidth)
  ) u_sums (
      .sum        (sum),
      .count      (sum_count),
      .mapped     (mapped),
      .parameter_k(parameter_next),
      .sum_next   (sum_next),
      .count_next (sum_count_next)
  );

  // Insert the step's word behind the held bits, then drop the code
  logic [ MergeBits-1:0] merged;
  logic [  HeldBits-1:0] shifted;
  logic [LevelWidth-1:0] total;

  always_comb begin
    merged = {held, (MergeBits - HeldBits)'(0)};
    if (pending) begin
      merged = merged | ({word, (MergeBits - WordBits)'(0)} >> level);
    end
  end

  assign shifted = HeldBits'((merged << length) >> (MergeBits - HeldBits));
  assign total   = level + (pending ? 7'(WordBits) : 7'd0);

  // Advance the lane
  always_ff @(posedge clk) begin
    if (load) begin
      held <= {load_bits, (HeldBits - 2 * WordBits)'(0)};
      level <= StartLevel;
      pending <= 1'b0;
      parameter_k <= StartParameter;
      sum <= StartSum;
      sum_count <= StartCount;
      exponent <= StartExponent;
    end else if (step) begin
      held <= shifted;
      level <= total - 7'(length);
      pending <= route && route_request;
      parameter_k <= parameter_next;
      sum <= sum_next;
      sum_count <= sum_count_next;
      exponent <= exponent_next;
    end
  end

  // Load a word only into a lane that asked for one
  always_ff @(posedge clk) begin
    if (route && route_request) begin
      word <= route_word;
    end
  end

endmodule
