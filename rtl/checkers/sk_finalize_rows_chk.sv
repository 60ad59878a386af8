// Finalize row stage checker

module sk_finalize_rows_chk (
    input logic clk,
    input logic rst_n,
    input logic data_valid,
    input logic recip_valid,
    input logic log2_valid,
    input logic m_valid,
    input logic scale_valid,
    input logic lse_valid,
    input logic result_valid,
    input logic job_valid,
    input logic ml_rd_enable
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

  // Both paths and the row delay line agree with the cell latencies
  assert_scale_aligned :
  assert property (scale_valid == result_valid)
  else $error("scale factor and row delay line out of step");

  assert_lse_aligned :
  assert property (lse_valid == result_valid)
  else $error("LSE and row delay line out of step");

  assert_recip_latency :
  assert property (data_valid |-> ##8 recip_valid)
  else $error("reciprocal latency is not 8");

  assert_m_aligned :
  assert property (m_valid == log2_valid)
  else $error("delayed m and log2 out of step");

  assert_log2_latency :
  assert property (data_valid |-> ##6 log2_valid)
  else $error("log2 latency is not 6");

  // A job is handed on only when its rows are all done
  assert_hand_idle :
  assert property (job_valid |-> !ml_rd_enable && !data_valid && !result_valid)
  else $error("job handed on with rows in flight");

endmodule
