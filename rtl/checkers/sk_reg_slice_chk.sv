// Register slice checker

module sk_reg_slice_chk (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic out_valid,
    input logic out_ready
);

  logic [1:0] occupancy;
  logic       push;
  logic       pop;

  // Stay quiet until the first reset, because a clock rising from X at time 0 is an edge.
  // The flag starts from its declaration since nothing can clear it before that reset.
  /* verilator lint_off PROCASSINIT */
  logic       reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  // Disable on the sampled reset as well. When rst_n rises in the same time step as a clock
  // edge, disable iff already sees it high while in_ready is still sampled low from reset.
  default disable iff (!rst_n || !$sampled(
      rst_n
  ) || !reset_seen);

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Track entries held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + 2'(push) - 2'(pop);
    end
  end

  assert_occupancy_bound :
  assert property (occupancy <= 2'd2)
  else $error("register slice holds more than two entries");

  assert_output_when_held :
  assert property ((occupancy != '0) == out_valid)
  else $error("out_valid does not match the entries held");

  assert_ready_when_room :
  assert property ((occupancy == 2'd2) == !in_ready)
  else $error("in_ready does not match the free space");

endmodule
