// Valid-ready handshake checker

module sk_handshake_chk #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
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

  // Hold offer until taken
  assert_valid_held :
  assert property (valid && !ready |=> valid)
  else $error("valid dropped before ready");

  assert_data_stable :
  assert property (valid && !ready |=> $stable(data))
  else $error("data changed while waiting for ready");

endmodule
