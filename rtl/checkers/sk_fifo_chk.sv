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

  // Judge nothing across a reset
  logic                  past_valid;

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
