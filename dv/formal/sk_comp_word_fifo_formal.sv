// Compressed stream beat FIFO proof harness

module sk_comp_word_fifo_formal #(
    parameter  int WIDTH      = 3,
    parameter  int DEPTH      = 4,
    parameter  int VIEW       = 2,
    localparam int CountWidth = $clog2(DEPTH + 1),
    localparam int PopWidth   = $clog2(VIEW + 1)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                track_select,
    input logic                in_valid,
    input logic [   WIDTH-1:0] in_data,
    input logic [PopWidth-1:0] pop
);

  logic                             in_ready;
  logic [      VIEW-1:0][WIDTH-1:0] view;
  logic [CountWidth-1:0]            count;

  // Start in reset
  /* verilator lint_off PROCASSINIT */
  logic                             first_cycle = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // Pop only beats that are held, as the decoder does
  always_comb begin
    if (rst_n) begin
      assume (CountWidth'(pop) <= count);
    end
  end

  sk_comp_word_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .VIEW (VIEW)
  ) u_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data (in_data),
      .view    (view),
      .count   (count),
      .pop     (pop)
  );

  sk_comp_word_fifo_prop_chk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .VIEW (VIEW)
  ) u_prop_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .track_select(track_select),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in_data     (in_data),
      .view        (view),
      .count       (count),
      .pop         (pop)
  );

endmodule
