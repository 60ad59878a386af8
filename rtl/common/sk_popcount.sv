// Population count

module sk_popcount #(
    parameter int WIDTH = 32,
    localparam int CountWidth = $clog2(WIDTH + 1)
) (
    input  logic [     WIDTH-1:0] bits,
    output logic [CountWidth-1:0] count
);

  localparam int Levels = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam int Leaves = 1 << Levels;

  logic [CountWidth-1:0] partial[Levels+1][Leaves];

  // Sum pairs level by level
  always_comb begin
    for (int level = 0; level <= Levels; level++) begin
      for (int index = 0; index < Leaves; index++) begin
        partial[level][index] = '0;
      end
    end
    for (int index = 0; index < WIDTH; index++) begin
      partial[0][index] = CountWidth'(bits[index]);
    end
    for (int level = 0; level < Levels; level++) begin
      for (int index = 0; index < (Leaves >> (level + 1)); index++) begin
        partial[level+1][index] = partial[level][2*index] + partial[level][2*index+1];
      end
    end
  end

  assign count = partial[Levels][0];

endmodule
