// Compress stream packer checker

module sk_compress_pack_chk #(
    parameter int OUT_DEPTH   = 6,
    parameter int COUNT_WIDTH = 3,
    parameter int HELD_WIDTH  = 6
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   go,
    input logic [            1:0] push_count,
    input logic [COUNT_WIDTH-1:0] out_count,
    input logic [ HELD_WIDTH-1:0] held_count,
    input logic [ HELD_WIDTH-1:0] appended_count,
    input logic                   group_valid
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

  // Check output space
  assert_group_allowed :
  assert property (in_valid |-> go)
  else $error("group sent without output space");

  assert_out_bound :
  assert property (int'(out_count) + int'(push_count) <= OUT_DEPTH)
  else $error("output FIFO overflow");

  // Check held words
  assert_held_bound :
  assert property (held_count <= HELD_WIDTH'(16))
  else $error("more than a beat of words held");

  assert_appended_bound :
  assert property (group_valid |-> appended_count <= HELD_WIDTH'(32))
  else $error("appended words exceed two beats");

endmodule
