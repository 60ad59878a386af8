// Walker fence proof harness

module sk_bt_walker_fence_formal
  import sk_pkg::*;
  import sk_bt_walker_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 req_valid,
    input logic                 req_all,
    input logic [    SEQ_W-1:0] req_seq,
    input logic [    JOB_W-1:0] req_job,
    input logic [PENDING_W+1:0] handed_over,
    input logic [  CLIENTS-1:0] release_valid,
    input logic [  EPOCH_W-1:0] release_fetch_epoch,
    input logic [  EPOCH_W-1:0] release_append_epoch
);

  logic [EPOCH_W-1:0] release_epoch[CLIENTS];
  logic [EPOCH_W-1:0] epoch;
  logic               apply;
  logic               apply_all;
  logic [  SEQ_W-1:0] apply_seq;
  logic               fence_done;
  logic [       31:0] fence_cycles;

  sk_inval_if inval ();

  // Start in reset
  /* verilator lint_off PROCASSINIT */
  logic first_cycle = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // Drive the invalidation source and the clients freely
  assign inval.req_valid = req_valid;
  assign inval.req_all = req_all;
  assign inval.req_seq = req_seq;
  assign inval.req_job = req_job;
  assign release_epoch[CLIENT_FETCH] = release_fetch_epoch;
  assign release_epoch[CLIENT_APPEND] = release_append_epoch;

  sk_bt_walker_fence u_fence (
      .clk          (clk),
      .rst_n        (rst_n),
      .inval        (inval),
      .handed_over  (handed_over),
      .release_valid(release_valid),
      .release_epoch(release_epoch),
      .epoch        (epoch),
      .apply        (apply),
      .apply_all    (apply_all),
      .apply_seq    (apply_seq),
      .fence_done   (fence_done),
      .fence_cycles (fence_cycles)
  );

endmodule

bind sk_bt_walker_fence sk_bt_walker_fence_prop_chk u_prop_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (inval.req_valid),
    .req_ready    (inval.req_ready),
    .done_valid   (inval.done_valid),
    .handed_over  (handed_over),
    .release_valid(release_valid),
    .release_epoch(release_epoch),
    .epoch        (epoch),
    .apply        (apply),
    .in_use       (in_use)
);
