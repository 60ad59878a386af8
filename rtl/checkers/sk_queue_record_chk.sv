// Completion writer checker

module sk_queue_record_chk
  import sk_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          record_start,
    input logic                          ring_full,
    input logic                          b_valid,
    input logic                          b_error,
    input logic                          order_valid,
    input logic                          job_failed,
    input sk_status_e                    fail_status,
    input sk_status_e                    lost_status,
    input logic       [RING_INDEX_W-1:0] issue_tail,
    input logic       [RING_INDEX_W-1:0] cring_tail,
    input logic       [RING_INDEX_W-1:0] index_mask,
    input logic                          record_waiting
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

  // Ring space and responses
  assert_not_full :
  assert property (record_start |-> !ring_full)
  else $error("record started into a full completion ring");

  assert_response_expected :
  assert property (b_valid |-> order_valid)
  else $error("record B response with no record outstanding");

  assert_outstanding_bound :
  assert property (((issue_tail - cring_tail) & index_mask) <= RING_INDEX_W'(JOBS))
  else $error("more records in flight than table entries");

  // Lost records
  assert_lost_reported :
  assert property (b_valid && order_valid && b_error |=> job_failed && fail_status == ST_RECORD_LOST)
  else $error("record write error not reported as a lost record");

  assert_own_status_when_lost :
  assert property (job_failed && fail_status != ST_RECORD_LOST |-> lost_status == ST_SUCCESS)
  else $error("own status of a lost record given for a record that was written");

  cover_record_lost :
  cover property (job_failed && fail_status == ST_RECORD_LOST && lost_status != ST_SUCCESS);

  cover_ring_full_waiting :
  cover property (ring_full && record_waiting);

endmodule
