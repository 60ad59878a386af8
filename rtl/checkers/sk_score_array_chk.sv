// Score array checker

module sk_score_array_chk
  import sk_pkg::*;
#(
    parameter int GROUP_WIDTH = 3,
    parameter int SLICE_WIDTH = 3,
    parameter int DRAIN_DELAY = 14
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            k_valid,
    input logic                            k_ready,
    input logic         [      DATA_W-1:0] k_data,
    input sk_elem_tag_t                    k_tag,
    input logic                            k_job_end,
    input logic                            score_valid,
    input logic         [TILE_TOKEN_W-1:0] score_token,
    input logic                            score_job_end,
    input logic                            score_tile_start,
    input logic                            score_tile_release,
    input logic                            issue_valid,
    input logic                            slice_start,
    input logic                            tile_start,
    input logic         [ GROUP_WIDTH-1:0] group,
    input logic         [ SLICE_WIDTH-1:0] slice,
    input logic         [ GROUP_WIDTH-1:0] shadow_group,
    input logic         [ SLICE_WIDTH-1:0] shadow_slice,
    input logic                            push_valid,
    input logic                            job_end_take,
    input logic                            stepping,
    input logic                            sum_valid,
    input logic                            acc_write
);

  logic [1:0] outstanding;
  logic [DRAIN_DELAY:1] issue_history;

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

  // K stream handshake
  sk_handshake_chk #(
      .WIDTH(DATA_W + $bits(sk_elem_tag_t) + 1)
  ) u_k_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(k_valid),
      .ready(k_ready),
      .data ({k_data, k_tag, k_job_end})
  );

  // Tiles sent and not yet released
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 2'(score_valid && score_tile_start) - 2'(score_tile_release);
    end
  end

  assert_credit :
  assert property (score_valid && score_tile_start |-> outstanding != 2'd2 || score_tile_release)
  else $error("tile sent without a free softmax buffer");

  assert_release :
  assert property (score_tile_release |-> outstanding != '0)
  else $error("tile released while none is outstanding");

  // A group's 16 beats leave back to back
  assert_group_burst :
  assert property (score_valid && !score_job_end && score_token != '1 |=>
                   score_valid && !score_job_end && score_token == $past(
      score_token
  ) + 1'b1)
  else $error("score beats of a group are not consecutive");

  assert_tile_start_token :
  assert property (score_valid && score_tile_start |-> score_token == '0 && !score_job_end)
  else $error("tile start away from token 0");

  // The Q shadow holds the step that starts
  assert_q_step :
  assert property (slice_start |-> shadow_group == (tile_start ? '0 : group) &&
                   shadow_slice == (tile_start ? '0 : slice))
  else $error("Q shadow holds another step");

  // Lane query tokens are ready when a group is pushed
  assert_steps_done :
  assert property (push_valid && !job_end_take |-> !stepping)
  else $error("group pushed before its query tokens were stepped");

  // Accumulator timing assumed by the drain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_history <= '0;
    end else begin
      issue_history <= {issue_history[DRAIN_DELAY-1:1], issue_valid};
    end
  end

  assert_sum_latency :
  assert property (sum_valid == issue_history[DRAIN_DELAY-2])
  else $error("slice sum out of step with the issue");

  assert_acc_latency :
  assert property (acc_write == issue_history[DRAIN_DELAY])
  else $error("accumulator write out of step with the issue");

endmodule
