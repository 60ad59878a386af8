// Compress encoder lane checker

module sk_compress_lane_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       push,
    input logic       word_in_ready,
    input logic       pop,
    input logic       head_valid,
    input logic [5:0] packed_count,
    input logic       pack_step,
    input logic       pack_flush,
    input logic [4:0] length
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

  // Check the word FIFO
  assert_word_room :
  assert property (push |-> word_in_ready)
  else $error("lane word FIFO overflow");

  assert_word_present :
  assert property (pop |-> head_valid)
  else $error("lane word FIFO underflow");

  // Check the packer
  assert_partial_word :
  assert property (packed_count < 6'd32)
  else $error("packer holds a whole word");

  assert_code_length :
  assert property (pack_step |-> length >= 5'd9 && length <= 5'd24)
  else $error("code length outside 9 to 24");

  assert_stage_single :
  assert property (!(pack_step && pack_flush))
  else $error("pack and flush in one cycle");

endmodule
