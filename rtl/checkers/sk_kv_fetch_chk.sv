// KV fetch checker

module sk_kv_fetch_chk
  import sk_pkg::*;
  import sk_kv_fetch_pkg::*;
#(
    parameter int SIDE_CLIENTS = 5,
    parameter int MAX_BURSTS   = 8
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic      [             1:0]               arvalid,
    input logic      [             1:0]               arready,
    input logic      [             1:0][  ADDR_W-1:0] araddr,
    input logic      [             1:0][         7:0] arlen,
    input logic      [             1:0][         2:0] arsize,
    input logic      [             1:0][         1:0] arburst,
    input logic      [             1:0][AXI_ID_W-1:0] arid,
    input logic      [             1:0]               rready,
    input logic      [             1:0]               beat_valid,
    input logic      [             1:0]               beat_ready,
    input logic      [             1:0][  DATA_W-1:0] beat_data,
    input sk_plane_t [             1:0]               beat_plane,
    input logic      [             1:0]               beat_sop,
    input logic      [             1:0]               beat_eop,
    input logic      [             1:0]               beat_job_end,
    input logic                                       ev_valid,
    input sk_event_e                                  ev_kind,
    input logic      [SIDE_CLIENTS-1:0]               side_req_valid,
    input logic      [SIDE_CLIENTS-1:0]               side_req_ready,
    input logic      [SIDE_CLIENTS-1:0][  ADDR_W-1:0] side_req_addr,
    input logic      [SIDE_CLIENTS-1:0][ BEATS_W-1:0] side_req_beats,
    input logic                                       xlat_req_valid,
    input logic                                       xlat_req_ready,
    input logic      [             1:0]               kv_beat,
    input logic      [             1:0]               kv_in_flight,
    input logic      [             1:0]               kv_last,
    input logic      [             1:0]               kv_expected_last,
    input logic      [             1:0]               side_beat,
    input logic      [             1:0]               side_space,
    input logic      [             1:0]               drain_push,
    input logic      [             1:0]               drain_space,
    input logic      [             1:0]               kv_issue,
    input logic      [             1:0][ EPOCH_W-1:0] kv_issue_epoch,
    input logic      [             1:0]               kv_issue_counted,
    input logic      [     EPOCH_W-1:0]               epoch,
    input logic                                       release_valid,
    input logic                                       release_busy,
    input logic      [TRANSLATIONS-1:0]               split,
    input logic      [TRANSLATIONS-1:0]               held,
    input logic      [             1:0]               bursts_full,
    input logic      [             1:0]               rob_full
);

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

  for (genvar port = 0; port < 2; port++) begin : g_port
    // Read address channel
    assert_ar_held :
    assert property (arvalid[port] && !arready[port] |=> arvalid[port] && $stable(
        araddr[port]
    ) && $stable(
        arlen[port]
    ) && $stable(
        arid[port]
    ))
    else $error("read address dropped or changed before it was taken");

    assert_ar_shape :
    assert property (arvalid[port] |-> arsize[port] == AXI_SIZE_64B && arburst[port] == AXI_BURST_INCR &&
                     arlen[port] < 8'(MAX_BURST_BEATS) && araddr[port][LINE_SHIFT-1:0] == '0)
    else $error("read burst is not INCR of at most 64 aligned beats");

    assert_ar_page :
    assert property (arvalid[port] |-> {1'b0, araddr[port][11:LINE_SHIFT]} + 7'(arlen[port]) < 7'd64)
    else $error("read burst crosses a 4 KiB boundary");

    assert_r_ready :
    assert property ($past(rst_n) |-> rready[port])
    else $error("RREADY low out of reset");

    // Returned beats match the burst they land in
    assert_kv_region :
    assert property (kv_beat[port] |-> kv_in_flight[port])
    else $error("KV beat for a region with no burst in flight");

    assert_kv_last :
    assert property (kv_beat[port] |-> kv_last[port] == kv_expected_last[port])
    else $error("RLAST does not match the burst length");

    assert_side_space :
    assert property (side_beat[port] |-> side_space[port])
    else $error("side read beat arrived without reserved space");

    assert_drain_space :
    assert property (drain_push[port] |-> drain_space[port])
    else $error("drain pushed into a full output FIFO");

    // Plane stream towards the decoder
    assert_beat_held :
    assert property (beat_valid[port] && !beat_ready[port] |=> beat_valid[port] && $stable(
        beat_data[port]
    ) && $stable(
        beat_plane[port]
    ) && $stable(
        beat_sop[port]
    ) && $stable(
        beat_eop[port]
    ) && $stable(
        beat_job_end[port]
    ))
    else $error("plane beat dropped or changed before it was taken");

    // A burst counts as issued in the cycle the port takes it from the issue engine, because
    // from then on it is outstanding and the fence waits for it, even if ARREADY holds it past
    // a flip. The walker's epoch register flips at the end of its invalidation cycle, so a burst
    // taken in that cycle still carries the old epoch and every later one the new epoch.
    assert_kv_epoch :
    assert property (kv_issue[port] |-> kv_issue_epoch[port] == epoch && kv_issue_counted[port])
    else $error("KV burst issued with an uncounted translation or one of an old epoch");

    assert_job_end_alone :
    assert property (beat_valid[port] && beat_job_end[port] |-> !beat_sop[port] && !beat_eop[port])
    else $error("job end beat marked as plane data");
  end

  // Note which read IDs each port has used since reset. Cover points inside a generate loop
  // share one coverage point in Verilator, so every port and value below is written out.
  logic [1:0][15:0] ids_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ids_seen <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (arvalid[port] && arready[port]) begin
          ids_seen[port][arid[port]] <= 1'b1;
        end
      end
    end
  end

  cover_port0_every_id :
  cover property (&ids_seen[0]);

  cover_port1_every_id :
  cover property (&ids_seen[1]);

  cover_port0_kv_and_side_ids :
  cover property (&ids_seen[0][MAX_BURSTS-1:0] && ids_seen[0][RD_ID_CONTROL]);

  cover_port1_kv_and_side_ids :
  cover property (&ids_seen[1][MAX_BURSTS-1:0] && ids_seen[1][RD_ID_COPY]);

  // Burst depth
  cover_port0_bursts_full :
  cover property (bursts_full[0]);

  cover_port1_bursts_full :
  cover property (bursts_full[1]);

  cover_port0_rob_full :
  cover property (rob_full[0]);

  cover_port1_rob_full :
  cover property (rob_full[1]);

  // Side read requests are 1 to 64 beats inside one 4 KiB page
  for (genvar client = 0; client < SIDE_CLIENTS; client++) begin : g_side
    assert_side_request :
    assert property (side_req_valid[client] |-> side_req_beats[client] != '0 &&
                     side_req_beats[client] <= BEATS_W'(MAX_BURST_BEATS) &&
                     {1'b0, side_req_addr[client][11:LINE_SHIFT]} + side_req_beats[client] <= 7'd64 &&
                     side_req_addr[client][LINE_SHIFT-1:0] == '0)
    else $error("side read request empty, too long, unaligned or across 4 KiB");

    assert_side_held :
    assert property (side_req_valid[client] && !side_req_ready[client] |=> side_req_valid[client] &&
                     $stable(
        side_req_addr[client]
    ) && $stable(
        side_req_beats[client]
    ))
    else $error("side read request dropped or changed before it was taken");
  end

  // Translations are released only once their bursts have returned
  assert_release_returned :
  assert property (release_valid |-> !release_busy)
  else $error("translation released with bursts in flight");

  assert_split_once :
  assert property ((split & held) == '0)
  else $error("slot split again before its old translation was released");

  assert_xlat_held :
  assert property (xlat_req_valid && !xlat_req_ready |=> xlat_req_valid)
  else $error("translation request dropped before it was taken");

  assert_event_kind :
  assert property (ev_valid |-> ev_kind == EV_ERROR)
  else $error("fetch sent an event other than an error");

endmodule
