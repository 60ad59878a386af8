// Reorder buffer proof harness

module sk_kv_fetch_rob_formal
  import sk_pkg::*;
  import sk_kv_fetch_pkg::*;
#(
    parameter  int MAX_BURSTS  = 2,
    // Longest burst in the proof, to keep the beat counters small
    parameter  int PROOF_BEATS = 3,
    localparam int RegionWidth = (MAX_BURSTS > 1) ? $clog2(MAX_BURSTS) : 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            push_valid,
    input sk_rob_item_t                    push_item,
    input logic         [XLAT_INDEX_W-1:0] burst_entry,
    input logic                            burst_take,
    input logic                            r_valid,
    input logic         [ RegionWidth-1:0] r_region,
    input logic         [      DATA_W-1:0] r_data,
    input logic                            r_error,
    input logic         [    CONTEXTS-1:0] gen,
    input logic         [    CONTEXTS-1:0] dead,
    input logic                            beat_ready
);

  logic                         push_ready;
  logic                         region_free;
  logic      [ RegionWidth-1:0] region;
  logic      [TRANSLATIONS-1:0] outstanding        [TAKES];
  logic                         bus_fail;
  logic      [       CTX_W-1:0] bus_fail_ctx;
  logic                         bus_fail_gen;
  logic                         beat_valid;
  logic      [      DATA_W-1:0] beat_data;
  sk_plane_t                    beat_plane;
  logic                         beat_sop;
  logic                         beat_eop;
  logic                         beat_job_end;

  // Start in reset
  /* verilator lint_off PROCASSINIT */
  logic                         first_cycle = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // Keep bursts short
  always_comb begin
    assume (int'(push_item.beats) <= PROOF_BEATS);
  end

  sk_kv_fetch_rob #(
      .MAX_BURSTS(MAX_BURSTS)
  ) u_rob (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (push_valid),
      .push_ready  (push_ready),
      .push_item   (push_item),
      .burst_entry (burst_entry),
      .burst_take  (burst_take),
      .region_free (region_free),
      .region      (region),
      .r_valid     (r_valid),
      .r_region    (r_region),
      .r_data      (r_data),
      .r_error     (r_error),
      .gen         (gen),
      .dead        (dead),
      .outstanding (outstanding),
      .bus_fail    (bus_fail),
      .bus_fail_ctx(bus_fail_ctx),
      .bus_fail_gen(bus_fail_gen),
      .beat_valid  (beat_valid),
      .beat_ready  (beat_ready),
      .beat_data   (beat_data),
      .beat_plane  (beat_plane),
      .beat_sop    (beat_sop),
      .beat_eop    (beat_eop),
      .beat_job_end(beat_job_end)
  );

endmodule

bind sk_kv_fetch_rob sk_kv_fetch_rob_prop_chk #(
    .MAX_BURSTS(MAX_BURSTS)
) u_prop_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .push_valid    (push_valid),
    .push_ready    (push_ready),
    .push_job_end  (push_item.job_end),
    .push_beats    (push_item.beats),
    .region_free   (region_free),
    .region        (region),
    .r_valid       (r_valid),
    .r_region      (r_region),
    .used_regions  (used_regions),
    .drain_region  (drain_region),
    .region_done   (region_done),
    .drain_read    (drain_read),
    .drain_skip    (drain_skip),
    .region_beats  (region_beats),
    .region_arrived(region_arrived),
    .region_flight (region_flight)
);
