// Exclusive prefix count of set bits

module sk_prefix_count #(
    parameter int WIDTH = 32,
    localparam int CountWidth = $clog2(WIDTH + 1)
) (
    input  logic [     WIDTH-1:0]                 bits,
    output logic [     WIDTH-1:0][CountWidth-1:0] prefix,
    output logic [CountWidth-1:0]                 total
);

  localparam int Levels = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  logic [CountWidth-1:0] partial[Levels+1][WIDTH];

  // Scan in log depth
  always_comb begin
    for (int index = 0; index < WIDTH; index++) begin
      partial[0][index] = CountWidth'(bits[index]);
    end
    for (int level = 0; level < Levels; level++) begin
      for (int index = 0; index < WIDTH; index++) begin
        if (index >= (1 << level)) begin
          partial[level+1][index] = partial[level][index] + partial[level][index-(1<<level)];
        end else begin
          partial[level+1][index] = partial[level][index];
        end
      end
    end
  end

  // Shift to exclusive counts
  always_comb begin
    prefix[0] = '0;
    for (int index = 1; index < WIDTH; index++) begin
      prefix[index] = partial[Levels][index-1];
    end
  end

  assign total = partial[Levels][WIDTH-1];

endmodule
