// Finalize checker

module sk_finalize_chk
  import sk_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  done_valid,
    input logic                  done_ready,
    input logic      [CTX_W-1:0] done_ctx,
    input logic                  release_valid,
    input logic      [CTX_W-1:0] release_ctx,
    input logic                  ev_valid,
    input sk_event_e             ev_kind,
    input logic                  norm_take,
    input logic                  killed_take,
    input logic                  norm_release
);

  // Stay quiet until the first reset, because a clock rising from X at time 0 is an edge.
  // The flag starts from its declaration since nothing can clear it before that reset.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  sk_handshake_chk #(
      .WIDTH(CTX_W)
  ) u_done_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(done_valid),
      .ready(done_ready),
      .data (done_ctx)
  );

  // Track done tokens per context until their release
  logic [CONTEXTS-1:0] open;
  logic [        15:0] jobs_in;
  logic [        15:0] events_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= '0;
      jobs_in <= '0;
      events_out <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (done_valid && done_ready && done_ctx == CTX_W'(c)) begin
          open[c] <= 1'b1;
        end else if (release_valid && release_ctx == CTX_W'(c)) begin
          open[c] <= 1'b0;
        end
      end
      jobs_in <= jobs_in + 16'(done_valid && done_ready);
      events_out <= events_out + 16'(ev_valid);
    end
  end

  assert_release_once :
  assert property (release_valid |-> open[release_ctx])
  else $error("release without an open done token");

  assert_done_after_release :
  assert property (done_valid && done_ready |-> !open[done_ctx])
  else $error("second done token before the context was released");

  assert_events_follow_jobs :
  assert property (ev_valid |-> 16'(jobs_in - events_out) != '0)
  else $error("output event without a job");

  assert_event_kind :
  assert property (ev_valid |-> ev_kind == EV_OUTPUT_DONE)
  else $error("finalize sent an event other than output done");

  assert_one_handoff :
  assert property (!(norm_take && killed_take))
  else $error("two jobs handed on in one cycle");

  assert_killed_release_alone :
  assert property (killed_take |-> !norm_release)
  else $error("killed release collides with a normal release");

endmodule
