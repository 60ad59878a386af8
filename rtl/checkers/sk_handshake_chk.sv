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

  // Stay quiet until the first reset, because a clock rising from X at time 0 is an edge.
  // The flag starts from its declaration since nothing can clear it before that reset.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // Hold offer until taken
  assert_valid_held :
  assert property (valid && !ready |=> valid)
  else $error("valid dropped before ready");

  assert_data_stable :
  assert property (valid && !ready |=> $stable(data))
  else $error("data changed while waiting for ready");

endmodule
