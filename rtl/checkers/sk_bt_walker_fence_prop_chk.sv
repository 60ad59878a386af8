// Walker fence property checker

module sk_bt_walker_fence_prop_chk
  import sk_pkg::*;
  import sk_bt_walker_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   req_valid,
    input logic                   req_ready,
    input logic                   done_valid,
    input logic [  PENDING_W+1:0] handed_over,
    input logic [    CLIENTS-1:0] release_valid,
    input logic [    EPOCH_W-1:0] release_epoch[   CLIENTS],
    input logic [    EPOCH_W-1:0] epoch,
    input logic                   apply,
    input logic [USE_COUNT_W-1:0] in_use       [1<<EPOCH_W]
);

  localparam int Epochs = 1 << EPOCH_W;
  localparam int HeldWidth = USE_COUNT_W + 1;
  localparam int HeldLimit = (1 << USE_COUNT_W) - 1;

  logic [HeldWidth-1:0] held              [Epochs];
  logic [HeldWidth-1:0] held_next         [Epochs];
  logic [HeldWidth-1:0] released          [Epochs];
  logic [HeldWidth-1:0] held_total;
  logic [  EPOCH_W-1:0] flipped_from;
  logic [  EPOCH_W-1:0] next_epoch;
  logic                 old_clear;
  logic [          1:0] open_requests;
  logic                 taken;

  // Stay quiet until the first reset, because a clock rising from X at time 0 is an edge.
  // The flag starts from its declaration since nothing can clear it before that reset.
  /* verilator lint_off PROCASSINIT */
  logic                 reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Count held translations per epoch from hand-overs and releases
  always_comb begin
    held_total = '0;
    for (int index = 0; index < Epochs; index++) begin
      released[index] = '0;
      for (int client = 0; client < CLIENTS; client++) begin
        if (release_valid[client] && release_epoch[client] == EPOCH_W'(index)) begin
          released[index] = released[index] + 1'b1;
        end
      end
      held_next[index] = held[index] - released[index];
      if (epoch == EPOCH_W'(index)) begin
        held_next[index] = held_next[index] + HeldWidth'(handed_over);
      end
      held_total = held_total + held[index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '{default: '0};
    end else begin
      held <= held_next;
    end
  end

  // Follow the open invalidation and the epoch it left
  assign taken = req_valid && req_ready;
  assign next_epoch = epoch + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_requests <= '0;
      flipped_from <= '0;
      old_clear <= 1'b0;
    end else begin
      open_requests <= open_requests + 2'(taken) - 2'(done_valid);
      if (apply) begin
        flipped_from <= epoch;
      end
      old_clear <= held[flipped_from] == '0;
    end
  end

  // Release only translations that are held, and hold no more than the counters can count
  for (genvar index = 0; index < Epochs; index++) begin : g_epoch
    assume_fence_release_held :
    assume property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        released[index] <= held[index]);

    assert_fence_count_exact :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        HeldWidth'(in_use[index]) == held[index]);
  end

  assume_fence_held_bound :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      int'(held_total) + int'(handed_over) <= HeldLimit);

  // Complete each invalidation once, after the old epoch has drained
  assert_fence_one_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) open_requests <= 2'd1);

  assert_fence_done_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !done_valid || open_requests == 2'd1);

  assert_fence_apply_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !apply || open_requests == 2'd1);

  assert_fence_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !done_valid || old_clear);

  // Enter only an epoch whose earlier translations are all released
  assert_fence_no_alias :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !apply || held[next_epoch] == '0);

endmodule
