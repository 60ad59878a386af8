// Score drain checker

module sk_score_drain_chk #(
    parameter int CREDIT_WIDTH = 2,
    parameter int CREDITS = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    push_valid,
    input logic                    push_ready,
    input logic [CREDIT_WIDTH-1:0] credits,
    input logic [CREDIT_WIDTH-1:0] pending_starts,
    input logic                    start,
    input logic                    busy
);


  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); assert_push_room :
  assert property (push_valid |-> push_ready)
  else $error("drain command queue overflow");

  assert_credit_range :
  assert property (int'(credits) <= CREDITS)
  else $error("more credits than softmax buffers");

  assert_pending_range :
  assert property (pending_starts <= 1)
  else $error("two tile starts wait for a credit");

  assert_one_drain :
  assert property (start |-> !busy)
  else $error("drain started while busy");

endmodule
