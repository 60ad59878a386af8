// Softmax arrival checker

module sk_softmax_arrive_chk
  import sk_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    data_beat,
    input logic                    first_beat,
    input logic [TILE_TOKEN_W-1:0] score_token
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Groups arrive as whole runs of tokens 0 to 15
  assert_first_beat :
  assert property (data_beat |-> first_beat == (score_token == '0))
  else $error("score beat out of token order");

endmodule
