// Score tile credit property checker

module sk_score_drain_prop_chk #(
    parameter int CREDITS       = 2,
    parameter int CREDIT_WIDTH  = 2,
    parameter int COMMAND_DEPTH = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    push_valid,
    input logic                    push_ready,
    input logic                    push_job_end,
    input logic                    push_tile_start,
    input logic                    start_group,
    input logic                    head_tile_start,
    input logic [CREDIT_WIDTH-1:0] credits,
    input logic [CREDIT_WIDTH-1:0] pending_starts,
    input logic                    overwrite_ok,
    input logic                    tile_release
);

  localparam int CountWidth = $clog2(COMMAND_DEPTH + 1) + 1;

  logic                  tile_taken;
  logic [CountWidth-1:0] tiles_out;
  logic [CountWidth-1:0] queued_starts;

  // Stay quiet until the first reset, because a clock rising from X at time 0 is an edge.
  // The flag starts from its declaration since nothing can clear it before that reset.
  /* verilator lint_off PROCASSINIT */
  logic                  reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Count tiles handed to the softmax and tile starts still queued
  assign tile_taken = start_group && head_tile_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tiles_out <= '0;
      queued_starts <= '0;
    end else begin
      tiles_out <= tiles_out + CountWidth'(tile_taken) - CountWidth'(tile_release);
      queued_starts <= queued_starts + CountWidth'(push_valid && push_tile_start) -
          CountWidth'(tile_taken);
    end
  end

  // Push only with space and tile starts only on groups
  assume_drain_push_space :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen) !push_valid || push_ready);

  assume_drain_start_group :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !push_valid || !(push_job_end && push_tile_start));

  // Push a tile start only while overwrite_ok holds, because the sequencer gates its slice 0 on it
  assume_drain_start_allowed :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(push_valid && push_tile_start) || overwrite_ok);

  // Return only tiles taken
  assume_drain_release_taken :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !tile_release || tiles_out != '0);

  // Keep credits and tiles in flight summing to the pool
  assert_drain_credit_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      int'(credits) + int'(tiles_out) == CREDITS);

  assert_drain_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(credits) <= CREDITS);

  assert_drain_tile_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !tile_taken || credits != '0);

  assert_drain_pending_starts :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      CountWidth'(pending_starts) == queued_starts);

endmodule
