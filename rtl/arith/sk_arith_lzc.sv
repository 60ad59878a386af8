// Leading-zero counter

module sk_arith_lzc #(
    parameter int WIDTH = 32,
    localparam int COUNT_WIDTH = $clog2(WIDTH + 1)
) (
    input  logic [      WIDTH-1:0] value,
    output logic [COUNT_WIDTH-1:0] count
);

  // Scan from the least significant bit so the highest one wins
  always_comb begin
    count = COUNT_WIDTH'(WIDTH);
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (value[bit_index]) count = COUNT_WIDTH'(WIDTH - 1 - bit_index);
    end
  end

endmodule
