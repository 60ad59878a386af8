// Softmax exponent pipeline checker

module sk_softmax_exp_chk (
    input logic clk,
    input logic rst_n,
    input logic p_valid,
    input logic p_job_end,
    input logic round_valid,
    input logic alpha_valid,
    input logic alpha_flag_valid
);


  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Side data delays match the arithmetic cells
  assert_p_latency :
  assert property (round_valid == (p_valid && !p_job_end))
  else $error("P result out of step with its chunk");

  assert_alpha_latency :
  assert property (alpha_valid == alpha_flag_valid)
  else $error("alpha result out of step with its row");

endmodule
