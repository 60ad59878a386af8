// Finalize normalizer checker

module sk_finalize_norm_chk
  import sk_finalize_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [BUFFER_COUNT_W-1:0] free,
    input logic [BUFFER_COUNT_W-1:0] allocated,
    input logic                      drained,
    input logic                      hold_load,
    input logic                      hold_active,
    input logic                      lse_write,
    input logic                      issue,
    input logic                      o_rd_enable,
    input logic                      release_valid,
    input logic                      data_valid
);

  // Judge nothing across a reset
  logic past_valid;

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

  // Buffer accounting
  assert_free_bound :
  assert property (free <= BUFFER_COUNT_W'(BUFFER_BEATS))
  else $error("write buffer count above its size");

  assert_no_underflow :
  assert property (drained |-> free != BUFFER_COUNT_W'(BUFFER_BEATS))
  else $error("beat drained from an empty buffer");

  assert_allocation_fits :
  assert property (allocated <= free)
  else $error("allocation beyond the buffer");

  // Held beats are written before the next slice completes
  assert_hold_free :
  assert property (hold_load |-> !hold_active)
  else $error("slice completed while the previous one is still being written");

  assert_lse_after_hold :
  assert property (lse_write |-> !hold_active)
  else $error("LSE beat written while held beats wait");

  // Reads are registered one cycle after the decision
  assert_read_registered :
  assert property (issue |=> o_rd_enable)
  else $error("O read not issued after the decision");

  assert_release_with_data :
  assert property (release_valid |-> data_valid)
  else $error("release without the last O word");

endmodule
