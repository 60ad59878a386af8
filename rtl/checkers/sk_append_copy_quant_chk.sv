// Append quantizer checker

module sk_append_copy_quant_chk
  import sk_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      out_valid,
    input logic [ELEMS_PER_BEAT-1:0] lane_valid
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

  // Match the tag delay to the cell latency
  assert_lanes_aligned :
  assert property (lane_valid == {ELEMS_PER_BEAT{out_valid}})
  else $error("quantizer lanes and tag delay disagree on the latency");

endmodule
