// Population and prefix count harness

module sk_counters_tb #(
    parameter int WIDTH = 13,
    localparam int CountWidth = $clog2(WIDTH + 1)
) (
    input  logic [     WIDTH-1:0]                 bits,
    output logic [CountWidth-1:0]                 count,
    output logic [     WIDTH-1:0][CountWidth-1:0] prefix,
    output logic [CountWidth-1:0]                 total
);

  sk_popcount #(
      .WIDTH(WIDTH)
  ) u_popcount (
      .bits (bits),
      .count(count)
  );

  sk_prefix_count #(
      .WIDTH(WIDTH)
  ) u_prefix_count (
      .bits  (bits),
      .prefix(prefix),
      .total (total)
  );

endmodule
