// Finalize writer checker

module sk_finalize_out_chk
  import sk_pkg::*;
  import sk_finalize_pkg::*;
#(
    parameter int FILL_WIDTH = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      filled_valid,
    input logic [    FILL_WIDTH-1:0] filled_beats,
    input logic [BUFFER_COUNT_W-1:0] unclaimed,
    input logic                      aw_valid,
    input logic                      aw_ready,
    input logic [        ADDR_W-1:0] aw_addr,
    input logic [       BEATS_W-1:0] aw_beats,
    input logic                      w_valid,
    input logic                      w_ready,
    input logic [        DATA_W-1:0] w_data,
    input logic [        STRB_W-1:0] w_strb,
    input logic                      w_last,
    input logic                      b_valid,
    input logic                      aw_offer,
    input logic                      aw_drop,
    input logic                      discard,
    input logic                      hand_off,
    input logic [         JOB_W-1:0] hand_off_job,
    input logic [               2:0] held,
    input logic [         JOB_W-1:0] held_job,
    input logic [               2:0] dropped_open,
    input logic                      read_pending,
    input logic                      out_in_ready,
    input logic                      error_in_ready,
    input logic                      retire,
    input logic                      retire_last,
    input logic                      event_valid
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

  // Handshakes of the own write client
  sk_handshake_chk #(
      .WIDTH(ADDR_W + BEATS_W)
  ) u_aw_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(aw_valid),
      .ready(aw_ready),
      .data ({aw_addr, aw_beats})
  );

  sk_handshake_chk #(
      .WIDTH(DATA_W + STRB_W + 1)
  ) u_w_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(w_valid),
      .ready(w_ready),
      .data ({w_data, w_strb, w_last})
  );

  // Bursts of 1 to 64 beats that stay inside a 4 KiB page
  assert_burst_page :
  assert property (aw_valid |->
      aw_beats != '0 && 13'(aw_addr[11:LINE_SHIFT]) + 13'(aw_beats) <= 13'(64) &&
      aw_addr[LINE_SHIFT-1:0] == '0)
  else $error("output burst crosses 4 KiB or has a bad length");

  // Beats are never claimed beyond what the buffer holds
  assert_unclaimed_bound :
  assert property (filled_valid |->
      unclaimed + BUFFER_COUNT_W'(filled_beats) <= BUFFER_COUNT_W'(BUFFER_BEATS))
  else $error("more beats filled than the buffer holds");

  // Queues that rely on credit never refuse
  assert_beat_space :
  assert property (read_pending |-> out_in_ready)
  else $error("beat queue full when a read returned");

  assert_response_space :
  assert property (b_valid |-> error_in_ready)
  else $error("response queue full");

  assert_event_present :
  assert property (retire && retire_last |-> event_valid)
  else $error("last response without a queued event");

  // Every held address belongs to one job, so a cancel only drops bursts of that job
  assert_held_one_job :
  assert property (hand_off && held != '0 |-> hand_off_job == held_job)
  else $error("address of a second job handed while the arbiter holds another");

  assert_held_report :
  assert property (aw_offer || aw_drop |-> held != '0)
  else $error("offer or drop reported with no address held");

  // Offers of a later job come only after the beats of dropped bursts are discarded
  assert_offer_after_discard :
  assert property (aw_offer |-> dropped_open == '0)
  else $error("output burst offered while dropped beats wait for their discard");

  cover_held_drop :
  cover property (aw_drop);

  // Count data beats owed to accepted addresses
  // Bursts of a job killed after its hand-off are left out of the data or discarded, so no beat
  // may go out or be discarded without an accepted address.
  localparam int OwedWidth = 12;

  logic [OwedWidth-1:0] w_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_owed <= '0;
    end else begin
      w_owed <= w_owed + (aw_valid && aw_ready ? OwedWidth'(aw_beats) : '0) -
          OwedWidth'(w_valid && w_ready) - OwedWidth'(discard);
    end
  end

  assert_w_owed :
  assert property ((w_valid && w_ready) || discard |-> w_owed != '0)
  else $error("output data beat without an accepted address");

  assert_discard_hidden :
  assert property (discard |-> !w_valid)
  else $error("output data beat discarded while offered");

endmodule
