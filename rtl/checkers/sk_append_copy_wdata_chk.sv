// Append write data checker

module sk_append_copy_wdata_chk
  import sk_pkg::*;
#(
    parameter int DATA_DEPTH = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            fp8,
    input logic                            burst_push,
    input logic                            burst_in_ready,
    input logic                            push,
    input logic                            data_in_ready,
    input logic                            half_valid,
    input logic                            inflight,
    input logic                            inflight_end,
    input logic [$clog2(DATA_DEPTH+1)-1:0] reserved,
    input logic [$clog2(DATA_DEPTH+1)-1:0] data_count
);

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

  // Never overrun the queues
  assert_burst_room :
  assert property (burst_push |-> burst_in_ready)
  else $error("append burst queue overrun");

  assert_data_room :
  assert property (push |-> data_in_ready)
  else $error("append write data queue overrun");

  // Reserve a place for every queued beat
  assert_reserved_bound :
  assert property (int'(reserved) <= DATA_DEPTH && data_count <= reserved)
  else $error("append write data reservation lost track");

  // Pair FP8 slices into beats
  assert_fp8_pairs :
  assert property (inflight && fp8 |-> half_valid == inflight_end)
  else $error("FP8 beat assembled from an unpaired slice");

  assert_bf16_whole :
  assert property (inflight && !fp8 |-> inflight_end && !half_valid)
  else $error("BF16 beat split into halves");

endmodule
