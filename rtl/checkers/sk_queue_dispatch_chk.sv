// Dispatch checker

module sk_queue_dispatch_chk
  import sk_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic [  QUEUES-1:0] offer,
    input logic [  QUEUES-1:0] grant,
    input logic                hold,
    input logic                alloc_valid,
    input logic                free_valid,
    input logic                dispatch_valid,
    input logic [   CTX_W-1:0] dispatch_ctx,
    input logic [CONTEXTS-1:0] ctx_reserved
);

  default clocking @(posedge clk);
  endclocking

  // Judge nothing across a reset
  logic past_valid;

  sk_reset_chk u_reset_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .past_valid(past_valid)
  );

  default disable iff (!rst_n || !$sampled(
      past_valid
  ));

  // Grants
  assert_grant_onehot :
  assert property ($onehot0(grant))
  else $error("two rings granted in one cycle");

  assert_grant_offered :
  assert property ((grant & ~offer) == '0)
  else $error("grant to a ring that offers nothing");

  assert_alloc_with_space :
  assert property (alloc_valid |-> free_valid && grant != '0)
  else $error("allocation without a free entry or grant");

  // Ring checks need a cycle to see a new entry
  assert_grant_spacing :
  assert property (grant != '0 |=> grant == '0)
  else $error("grants in two consecutive cycles");

  // The wait for the turn holder's head checks
  logic [1:0] held_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || !hold) begin
      held_cycles <= '0;
    end else if (held_cycles != 2'd3) begin
      held_cycles <= held_cycles + 1'b1;
    end
  end

  assert_hold_bounded :
  assert property (hold |-> held_cycles < 2'd2)
  else $error("dispatch held for the turn holder more than two cycles");

  assert_dispatch_reserved :
  assert property (dispatch_valid |-> ctx_reserved[dispatch_ctx])
  else $error("dispatch into a context that was not reserved");

endmodule
