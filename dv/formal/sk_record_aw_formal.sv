// Record AW back-pressure proof harness

module sk_record_aw_formal
  import sk_pkg::*;
  import sk_queue_pkg::*;
#(
    parameter bit WRITER = 1'b1
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input sk_cring_cfg_t                                cring,
    input logic             [    JOBS-1:0]              complete,
    input sk_queue_result_t [    JOBS-1:0]              result,
    input logic                                         record_aw_valid,
    input logic             [  ADDR_W-1:0]              record_aw_addr,
    input logic                                         record_w_valid,
    input logic             [  DATA_W-1:0]              record_w_data,
    input logic             [  STRB_W-1:0]              record_w_strb,
    input logic             [         2:0]              other_aw_valid,
    input logic             [         2:0]              other_w_valid,
    input logic             [         2:0]              other_w_last,
    input logic             [         1:0]              other_aw_cancel,
    input logic             [         2:0][ ADDR_W-1:0] other_aw_addr,
    input logic             [         2:0][BEATS_W-1:0] other_aw_beats,
    input logic             [         2:0][ DATA_W-1:0] other_w_data,
    input logic             [         2:0][ STRB_W-1:0] other_w_strb,
    input logic                                         awready,
    input logic                                         wready,
    input logic             [AXI_ID_W-1:0]              bid,
    input logic             [         1:0]              bresp,
    input logic                                         bvalid
);

  logic                          write_beat;
  logic                          idle;
  logic                          record_start;
  logic       [       JOB_W-1:0] record_start_entry;
  logic                          record_done;
  logic       [       JOB_W-1:0] record_done_entry;
  logic       [RING_INDEX_W-1:0] cring_tail;
  logic                          record_written;
  logic                          job_failed;
  logic       [       TAG_W-1:0] fail_tag;
  logic       [RING_INDEX_W-1:0] fail_index;
  sk_status_e                    fail_status;
  logic       [     QUEUE_W-1:0] fail_queue;
  sk_status_e                    lost_status;
  logic                          record_lost;
  logic       [RING_INDEX_W-1:0] lost_slot;

  sk_wr_if output_wr ();
  sk_wr_if record_wr ();
  sk_wr_if append_wr ();
  sk_wr_if copy_wr ();
  sk_axi_wr_if axi_w ();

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

  // Leave the other clients free, handshake rules included, because each has its own slot
  assign output_wr.aw_valid  = other_aw_valid[0];
  assign output_wr.aw_addr   = other_aw_addr[0];
  assign output_wr.aw_beats  = other_aw_beats[0];
  assign output_wr.w_valid   = other_w_valid[0];
  assign output_wr.w_data    = other_w_data[0];
  assign output_wr.w_strb    = other_w_strb[0];
  assign output_wr.w_last    = other_w_last[0];

  assign append_wr.aw_valid  = other_aw_valid[1];
  assign append_wr.aw_addr   = other_aw_addr[1];
  assign append_wr.aw_beats  = other_aw_beats[1];
  assign append_wr.w_valid   = other_w_valid[1];
  assign append_wr.w_data    = other_w_data[1];
  assign append_wr.w_strb    = other_w_strb[1];
  assign append_wr.w_last    = other_w_last[1];

  assign copy_wr.aw_valid    = other_aw_valid[2];
  assign copy_wr.aw_addr     = other_aw_addr[2];
  assign copy_wr.aw_beats    = other_aw_beats[2];
  assign copy_wr.w_valid     = other_w_valid[2];
  assign copy_wr.w_data      = other_w_data[2];
  assign copy_wr.w_strb      = other_w_strb[2];
  assign copy_wr.w_last      = other_w_last[2];

  // Let the output and copy clients cancel at will
  assign output_wr.aw_cancel = other_aw_cancel[0];
  assign copy_wr.aw_cancel   = other_aw_cancel[1];

  // Leave the bus free as well, since no property needs AXI rules from the subordinate
  assign axi_w.awready       = awready;
  assign axi_w.wready        = wready;
  assign axi_w.bid           = bid;
  assign axi_w.bresp         = bresp;
  assign axi_w.bvalid        = bvalid;

  // Drive the record client from the completion writer or from free inputs
  if (WRITER) begin : g_writer
    sk_queue_record u_record (
        .clk               (clk),
        .rst_n             (rst_n),
        .cring             (cring),
        .complete          (complete),
        .result            (result),
        .record_start      (record_start),
        .record_start_entry(record_start_entry),
        .record_done       (record_done),
        .record_done_entry (record_done_entry),
        .cring_tail        (cring_tail),
        .record_written    (record_written),
        .job_failed        (job_failed),
        .fail_tag          (fail_tag),
        .fail_index        (fail_index),
        .fail_status       (fail_status),
        .fail_queue        (fail_queue),
        .lost_status       (lost_status),
        .record_lost       (record_lost),
        .lost_slot         (lost_slot),
        .record_wr         (record_wr.client)
    );
  end else begin : g_client
    // Keep the one-beat record format and nothing else
    assign record_wr.aw_valid = record_aw_valid;
    assign record_wr.aw_addr  = record_aw_addr;
    assign record_wr.aw_beats = BEATS_W'(1);
    assign record_wr.w_valid  = record_w_valid;
    assign record_wr.w_data   = record_w_data;
    assign record_wr.w_strb   = record_w_strb;
    assign record_wr.w_last   = 1'b1;
  end

  sk_finalize_arb u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .output_wr (output_wr.cancel_server),
      .record_wr (record_wr.server),
      .append_wr (append_wr.server),
      .copy_wr   (copy_wr.cancel_server),
      .axi_w     (axi_w.master),
      .write_beat(write_beat),
      .idle      (idle)
  );

  // Watch the record client at the arbiter ports and its slot
  localparam int RecordClient = int'(WR_ID_COMPLETION);

  logic       aw_taken;
  logic       w_done;
  logic       accepted;
  logic       record_taken;
  logic [1:0] record_lagging;
  logic [1:0] record_waiting;
  logic [1:0] occupancy;
  logic [2:0] record_open;
  logic       record_early;

  /* verilator lint_off PROCASSINIT */
  logic       reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign aw_taken = record_wr.aw_valid && record_wr.aw_ready;
  assign w_done = record_wr.w_valid && record_wr.w_ready && record_wr.w_last;

  // Count record AWs in the slot as sk_finalize_arb_chk does, since Yosys cannot read that checker
  assign record_taken = accepted && axi_w.awid == AXI_ID_W'(RecordClient);
  assign record_waiting = record_lagging - 2'(record_taken);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= 1'b0;
      record_lagging <= '0;
    end else begin
      accepted <= u_arb.aw_accept;
      record_lagging <= record_waiting + 2'(aw_taken);
    end
  end

  // Follow open W beats and early AWs as sk_finalize_arb_chk does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_open  <= '0;
      record_early <= 1'b0;
    end else begin
      record_open <= record_open + 3'(aw_taken) - 3'(w_done);
      if (aw_taken && record_open != '0) begin
        record_early <= 1'b1;
      end else if (record_open == '0) begin
        record_early <= 1'b0;
      end
    end
  end

  // Compare the count with the real slot
  assign occupancy = 2'(u_arb.g_client[RecordClient].u_aw_slice.out_valid) +
      2'(u_arb.g_client[RecordClient].u_aw_slice.skid_valid);

  assert_record_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) record_waiting == occupancy);

  // Keep the open count within its three bits, two in the slot and four in the order FIFO
  assert_record_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) record_open <= 3'd6);

  // Prove the simulation form, which excuses an early AW
  assert_record_aw_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      record_early || record_wr.aw_ready);

  // Check that the completion writer never offers early, so its slot never fills
  if (WRITER) begin : g_writer_checks
    assert_record_never_early :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !record_early);

    assert_record_aw_always_ready :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) record_wr.aw_ready);

    assert_record_single :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) occupancy <= 2'd1);
  end

endmodule
