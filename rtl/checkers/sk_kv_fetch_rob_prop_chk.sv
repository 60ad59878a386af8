// Reorder buffer region property checker

module sk_kv_fetch_rob_prop_chk
  import sk_pkg::*;
#(
    parameter  int MAX_BURSTS  = 8,
    localparam int RegionWidth = (MAX_BURSTS > 1) ? $clog2(MAX_BURSTS) : 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_valid,
    input logic                   push_ready,
    input logic                   push_job_end,
    input logic [    BEATS_W-1:0] push_beats,
    input logic                   region_free,
    input logic [RegionWidth-1:0] region,
    input logic                   r_valid,
    input logic [RegionWidth-1:0] r_region,
    input logic [  RegionWidth:0] used_regions,
    input logic [RegionWidth-1:0] drain_region,
    input logic                   region_done,
    input logic                   drain_read,
    input logic                   drain_skip,
    input logic [    BEATS_W-1:0] region_beats  [MAX_BURSTS],
    input logic [    BEATS_W-1:0] region_arrived[MAX_BURSTS],
    input logic [ MAX_BURSTS-1:0] region_flight
);

  logic                  allocate;
  logic                  drain_step;
  logic [MAX_BURSTS-1:0] region_busy;
  logic [ RegionWidth:0] busy_count;
  logic [   BEATS_W-1:0] drained;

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

  assign allocate   = push_valid && !push_job_end;
  assign drain_step = drain_read || drain_skip;

  // Track allocated regions and the beats drained from the oldest one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      region_busy <= '0;
      drained <= '0;
    end else begin
      for (int index = 0; index < MAX_BURSTS; index++) begin
        if (allocate && region == RegionWidth'(index)) begin
          region_busy[index] <= 1'b1;
        end else if (region_done && drain_region == RegionWidth'(index)) begin
          region_busy[index] <= 1'b0;
        end
      end
      if (region_done) begin
        drained <= '0;
      end else if (drain_step) begin
        drained <= drained + 1'b1;
      end
    end
  end

  always_comb begin
    busy_count = '0;
    for (int index = 0; index < MAX_BURSTS; index++) begin
      busy_count = busy_count + (RegionWidth + 1)'(region_busy[index]);
    end
  end

  // Push only with space, whole bursts, and beats only for bursts in flight
  assume_rob_push_space :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !push_valid || push_ready && (push_job_end || region_free));

  assume_rob_burst_beats :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !allocate || push_beats != '0 && int'(push_beats) <= MAX_BURST_BEATS);

  assume_rob_beat_in_flight :
  assume property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !r_valid || region_flight[r_region]);

  // Keep at most MAX_BURSTS regions
  assert_rob_region_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      int'(used_regions) <= MAX_BURSTS);

  assert_rob_region_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) used_regions == busy_count);

  assert_rob_allocate_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !allocate || !region_busy[region]);

  // Free a region only after every beat arrived and was drained
  assert_rob_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !region_done || region_busy[drain_region]);

  assert_rob_done_arrived :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !region_done || !region_flight[drain_region] &&
      region_arrived[drain_region] == region_beats[drain_region]);

  assert_rob_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !region_done || drained == region_beats[drain_region] - 1'b1);

  assert_rob_read_arrived :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !drain_step || region_arrived[drain_region] > drained);

endmodule
