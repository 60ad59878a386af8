// FIFO checker

module sk_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic                  in_ready,
    input logic                  out_valid,
    input logic                  out_ready,
    input logic [     WIDTH-1:0] out_data,
    input logic [CountWidth-1:0] count
);

  logic                  push;
  logic                  pop;
  logic                  full;
  logic [CountWidth-1:0] count_expected;

  // Stay quiet until the first reset, because a clock rising from X at time 0 is an edge.
  // The flag starts from its declaration since nothing can clear it before that reset.
  /* verilator lint_off PROCASSINIT */
  logic                  reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;
  assign full = int'(count) == DEPTH;

  // Check overflow and underflow
  assert_no_overflow :
  assert property (push && full |-> pop)
  else $error("push into a full FIFO without a pop");

  assert_no_underflow :
  assert property (out_valid |-> count != '0)
  else $error("pop offered from an empty FIFO");

  // Track occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_expected <= '0;
    end else begin
      count_expected <= count + CountWidth'(push) - CountWidth'(pop);
    end
  end

  assert_count_bound :
  assert property (int'(count) <= DEPTH)
  else $error("count above DEPTH");

  assert_count_tracks :
  assert property (count == count_expected)
  else $error("count does not follow pushes and pops");

  // Hold output while stalled
  assert_output_stable :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("output changed while stalled");

endmodule
