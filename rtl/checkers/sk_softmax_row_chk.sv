// Softmax row stage checker

module sk_softmax_row_chk
  import sk_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              mul_valid,
    input logic              update,
    input logic              first,
    input logic [FP32_W-1:0] ml_rd_m,
    input logic              ml_rd_contributed
);


  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The store and the local running state agree on every updated row
  assert_contributed :
  assert property (mul_valid && update |-> ml_rd_contributed == !first)
  else $error("stored contributed bit differs from the local state");

  assert_stored_max :
  assert property (mul_valid && update && !first |-> ml_rd_m != FP32_NEG_INF)
  else $error("contributed row has a stored maximum of minus infinity");

endmodule
