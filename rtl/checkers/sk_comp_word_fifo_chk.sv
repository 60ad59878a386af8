// Compressed stream beat FIFO checker

module sk_comp_word_fifo_chk #(
    parameter int DEPTH = 8,
    parameter int COUNT_WIDTH = 4,
    parameter int POP_WIDTH = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input logic [COUNT_WIDTH-1:0] count,
    input logic [  POP_WIDTH-1:0] pop
);

  // Judge nothing across a reset
  logic past_valid;

  sk_reset_chk u_reset_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .past_valid(past_valid)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !$sampled(
      past_valid
  ));

  // Check occupancy
  assert_count_bound :
  assert property (int'(count) <= DEPTH)
  else $error("beat count above DEPTH");

  assert_no_underflow :
  assert property (COUNT_WIDTH'(pop) <= count)
  else $error("pop of more beats than held");

  assert_count_tracks :
  assert property (count == $past(count) + COUNT_WIDTH'($past(push)) - COUNT_WIDTH'($past(pop)))
  else $error("count does not follow pushes and pops");

endmodule
