// Block-table walker checker

module sk_bt_walker_chk
  import sk_pkg::*;
#(
    parameter  int USE_COUNT_W = 8,
    parameter  int SETS        = 64,
    localparam int SetWidth    = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int Ways        = sk_bt_walker_pkg::WAYS,
    localparam int WayWidth    = $clog2(Ways),
    localparam int TagWidth    = $bits(sk_bt_walker_pkg::sk_btc_tag_t)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [            1:0] req_valid,
    input logic [            1:0] req_ready,
    input logic [            1:0] rsp_valid,
    input logic [            1:0] rsp_invalid,
    input logic [            1:0] rsp_bus_error,
    input logic [            1:0] request_take,
    input logic [            1:0] request_space,
    input logic                   inval_req_valid,
    input logic                   inval_req_ready,
    input logic                   inval_done_valid,
    input logic                   line_req_valid,
    input logic                   line_req_ready,
    input logic [     ADDR_W-1:0] line_req_addr,
    input logic [    BEATS_W-1:0] line_req_beats,
    input logic                   line_rsp_valid,
    input logic                   line_rsp_ready,
    input logic                   line_rsp_last,
    input logic                   commit_valid,
    input logic                   order_valid,
    input logic                   miss_valid,
    input logic                   miss_merge,
    input logic [            2:0] free_walks,
    input logic                   stage_valid,
    input logic [            3:0] way_match,
    input logic                   install,
    input logic [   SetWidth-1:0] install_set,
    input logic [   WayWidth-1:0] install_way,
    input logic [   TagWidth-1:0] install_tag,
    input logic [       Ways-1:0] way_valid       [SETS],
    input logic [      SEQ_W-1:0] way_seq         [SETS][Ways],
    input logic                   apply,
    input logic                   waiting,
    input logic [    EPOCH_W-1:0] epoch,
    input logic [USE_COUNT_W-1:0] in_use          [   2],
    input logic [USE_COUNT_W-1:0] added           [   2],
    input logic [USE_COUNT_W-1:0] removed         [   2],
    input logic                   lookup_hit,
    input logic                   rewalk,
    input logic                   commit_stale,
    input logic                   fill_busy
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

  // Line reads
  assert_line_held :
  assert property (line_req_valid && !line_req_ready |=> line_req_valid && $stable(line_req_addr))
  else $error("line read request dropped or changed before it was taken");

  assert_line_single :
  assert property (line_req_valid |-> line_req_beats == BEATS_W'(1) && line_req_addr[5:0] == '0)
  else $error("line read is not one aligned beat");

  assert_line_last :
  assert property (line_rsp_valid && line_rsp_ready |-> line_rsp_last)
  else $error("line response without last");

  assert_commit_walk :
  assert property (commit_valid |-> order_valid)
  else $error("line returned with no walk in flight");

  // Lookups and answers
  for (genvar client = 0; client < 2; client++) begin : g_client
    assert_request_held :
    assert property (req_valid[client] && !req_ready[client] |=> req_valid[client])
    else $error("translation request dropped before it was taken");

    assert_answer_kind :
    assert property (rsp_valid[client] |-> !(rsp_invalid[client] && rsp_bus_error[client]))
    else $error("answer both invalid and bus error");

    assert_queue_space :
    assert property (request_take[client] |-> request_space[client])
    else $error("lookup taken with its answer queue full");
  end

  assert_walk_available :
  assert property (miss_valid && !miss_merge |-> free_walks != '0)
  else $error("miss with no free walk slot");

  // Judge the match only with an operation in L1. With L1 empty the way RAMs still show the words
  // of their last read, and the bypass covers only the latest install.
  assert_single_way :
  assert property (stage_valid |-> $onehot0(way_match))
  else $error("lookup hit in more than one way");

  // Keep a copy of the tag written into each way
  logic [TagWidth-1:0] tag_copy  [SETS][Ways];
  logic                duplicate;

  always_ff @(posedge clk) begin
    if (install) begin
      tag_copy[install_set][install_way] <= install_tag;
    end
  end

  // Find a set holding one entry twice
  always_comb begin
    duplicate = 1'b0;
    for (int set = 0; set < SETS; set++) begin
      for (int first = 0; first < Ways; first++) begin
        for (int second = first + 1; second < Ways; second++) begin
          if (way_valid[set][first] && way_valid[set][second] &&
              way_seq[set][first] == way_seq[set][second] &&
              tag_copy[set][first] == tag_copy[set][second]) begin
            duplicate = 1'b1;
          end
        end
      end
    end
  end

  assert_single_copy :
  assert property (!duplicate)
  else $error("one set holds the same entry in two valid ways");

  // Fence
  assert_install_before_fence :
  assert property (install |-> !apply)
  else $error("fill entry installed in the invalidation cycle");

  assert_epoch_at_apply :
  assert property (!$stable(epoch) |-> $past(apply))
  else $error("epoch changed outside an invalidation");

  assert_one_fence :
  assert property (inval_req_valid && inval_req_ready |-> !waiting)
  else $error("invalidation taken while another is in progress");

  assert_done_after_wait :
  assert property (inval_done_valid |-> $past(waiting))
  else $error("invalidation done without one in progress");

  for (genvar index = 0; index < 2; index++) begin : g_count
    assert_count_range :
    assert property ({1'b0, removed[index]} <= {1'b0, in_use[index]} + {1'b0, added[index]} &&
                     {1'b0, in_use[index]} + {1'b0, added[index]} < {1'b1, USE_COUNT_W'(0)})
    else $error("translation count of an epoch left its range");
  end

  // Lookups and walks
  cover_hit :
  cover property (lookup_hit);

  cover_miss :
  cover property (miss_valid && !miss_merge);

  cover_merge :
  cover property (miss_valid && miss_merge);

  cover_four_walks :
  cover property (free_walks == '0);

  cover_rewalk_invalid :
  cover property (rewalk);

  // Invalidations against walks and fills
  cover_walk_meets_invalidation :
  cover property (commit_valid && commit_stale);

  cover_fill_straddles_invalidation :
  cover property (apply && fill_busy);

  cover_epoch_flip_held :
  cover property (apply && in_use[epoch] != '0);

endmodule
