// Value array pipeline checker

module sk_value_mac_chk (
    input logic clk,
    input logic rst_n,
    input logic sum_expected,
    input logic sum_valid,
    input logic update_expected,
    input logic update_valid
);


  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Tag stages match the arithmetic cells
  assert_sum_latency :
  assert property (sum_valid == sum_expected)
  else $error("tile sum out of step with its tag");

  assert_update_latency :
  assert property (update_valid == update_expected)
  else $error("O update out of step with its tag");

endmodule
