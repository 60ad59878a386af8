// Write master checker

module sk_finalize_arb_chk
  import sk_pkg::*;
(
    input logic                                                clk,
    input logic                                                rst_n,
    input logic [        WR_CLIENTS-1:0]                       client_aw_valid,
    input logic [        WR_CLIENTS-1:0]                       client_aw_ready,
    input logic [        WR_CLIENTS-1:0][(ADDR_W+BEATS_W)-1:0] client_aw,
    input logic [        WR_CLIENTS-1:0]                       client_w_valid,
    input logic [        WR_CLIENTS-1:0]                       client_w_ready,
    input logic [        WR_CLIENTS-1:0][   (DATA_W+STRB_W):0] client_w,
    input logic [        WR_CLIENTS-1:0]                       client_b_valid,
    input logic                                                aw_accept,
    input logic [$clog2(WR_CLIENTS)-1:0]                       accept_client,
    input logic [           BEATS_W-1:0]                       accept_beats,
    input logic [        WR_CLIENTS-1:0]                       client_cancel,
    input logic [        WR_CLIENTS-1:0]                       client_drop,
    input logic [          AXI_ID_W-1:0]                       awid,
    input logic [            ADDR_W-1:0]                       awaddr,
    input logic [                   7:0]                       awlen,
    input logic [                   2:0]                       awsize,
    input logic [                   1:0]                       awburst,
    input logic                                                awlock,
    input logic [                   3:0]                       awcache,
    input logic [                   2:0]                       awprot,
    input logic                                                awvalid,
    input logic                                                awready,
    input logic [            DATA_W-1:0]                       wdata,
    input logic [            STRB_W-1:0]                       wstrb,
    input logic                                                wlast,
    input logic                                                wvalid,
    input logic                                                wready,
    input logic [          AXI_ID_W-1:0]                       bid,
    input logic                                                bvalid,
    input logic                                                bready
);

  localparam int OutputClient = int'(WR_ID_OUTPUT);
  localparam int RecordClient = int'(WR_ID_COMPLETION);
  localparam int AppendClient = int'(WR_ID_APPEND);
  localparam int CopyClient = int'(WR_ID_COPY);
  localparam int OrderSlots = 8;
  localparam int SlotWidth = $clog2(OrderSlots);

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

  // Client handshakes
  for (genvar client = 0; client < WR_CLIENTS; client++) begin : g_client
    sk_handshake_chk #(
        .WIDTH(ADDR_W + BEATS_W)
    ) u_aw_chk (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(client_aw_valid[client]),
        .ready(client_aw_ready[client]),
        .data (client_aw[client])
    );

    // The copy client clears the beats of withdrawn bursts from its W slice
    sk_handshake_chk #(
        .WIDTH(DATA_W + STRB_W + 1)
    ) u_w_chk (
        .clk  (clk),
        .rst_n(rst_n && !(client == CopyClient && client_cancel[client])),
        .valid(client_w_valid[client]),
        .ready(client_w_ready[client]),
        .data (client_w[client])
    );
  end

  // AXI handshakes
  sk_handshake_chk #(
      .WIDTH(AXI_ID_W + ADDR_W + 8 + 3 + 2 + 1 + 4 + 3)
  ) u_axi_aw_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(awvalid),
      .ready(awready),
      .data ({awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot})
  );

  sk_handshake_chk #(
      .WIDTH(DATA_W + STRB_W + 1)
  ) u_axi_w_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wvalid),
      .ready(wready),
      .data ({wdata, wstrb, wlast})
  );

  // Burst attributes
  assert_aw_attributes :
  assert property (awvalid |-> awsize == AXI_SIZE_64B && awburst == AXI_BURST_INCR && !awlock &&
      awcache == AXI_CACHE && awprot == AXI_PROT && awid < AXI_ID_W'(WR_CLIENTS))
  else $error("AW attributes differ from the fixed set");

  assert_aw_page :
  assert property (awvalid |-> awlen < 8'd64 && awaddr[LINE_SHIFT-1:0] == '0 &&
      13'(awaddr[11:LINE_SHIFT]) + 13'(awlen) < 13'(64))
  else $error("AW burst crosses 4 KiB or exceeds 64 beats");

  // Never offer an address while its client cancels
  assert_cancel :
  assert property (aw_accept |-> !client_cancel[accept_client])
  else $error("AW offered while its client cancels");

  assert_bready :
  assert property ($past(rst_n) |-> bready)
  else $error("BREADY low out of reset");

  // WLAST on exactly the last beat of each accepted burst, in acceptance order
  logic [BEATS_W-1:0] slot_beats[OrderSlots];
  logic [SlotWidth:0] slot_count;
  logic [SlotWidth-1:0] slot_head;
  logic [SlotWidth-1:0] slot_tail;
  logic [BEATS_W-1:0] w_beat;
  logic w_done;

  assign w_done = wvalid && wready && wlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_count <= '0;
      slot_head <= '0;
      slot_tail <= '0;
      w_beat <= '0;
    end else begin
      if (aw_accept) begin
        slot_beats[slot_tail] <= accept_beats;
        slot_tail <= slot_tail + 1'b1;
      end
      if (w_done) begin
        slot_head <= slot_head + 1'b1;
      end
      slot_count <= slot_count + (SlotWidth + 1)'(aw_accept) - (SlotWidth + 1)'(w_done);
      if (wvalid && wready) begin
        w_beat <= wlast ? '0 : w_beat + 1'b1;
      end
    end
  end

  assert_w_has_burst :
  assert property (wvalid |-> slot_count != '0)
  else $error("W beat without an accepted burst");

  assert_wlast :
  assert property (wvalid |-> wlast == (w_beat == slot_beats[slot_head] - 1'b1))
  else $error("WLAST not on the last beat of its burst");

  assert_order_slots :
  assert property (slot_count < (SlotWidth + 1)'(OrderSlots))
  else $error("more bursts open than the checker tracks");

  // Responses never outnumber bursts, per client
  // The counts wrap, so their difference is compared rather than the counts themselves.
  logic [15:0] issued  [WR_CLIENTS];
  logic [15:0] answered[WR_CLIENTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int client = 0; client < WR_CLIENTS; client++) begin
        issued[client]   <= '0;
        answered[client] <= '0;
      end
    end else begin
      for (int client = 0; client < WR_CLIENTS; client++) begin
        issued[client]   <= issued[client] + 16'(awvalid && awready && awid == AXI_ID_W'(client));
        answered[client] <= answered[client] + 16'(client_b_valid[client]);
      end
    end
  end

  assert_b_id :
  assert property (bvalid |-> bid < AXI_ID_W'(WR_CLIENTS))
  else $error("write response with an ID no client uses");

  for (genvar client = 0; client < WR_CLIENTS; client++) begin : g_count
    assert_b_count :
    assert property (client_b_valid[client] |-> 16'(issued[client] - answered[client]) != '0)
    else $error("more write responses than bursts for a client");
  end

  // Count record AWs in the arbiter slot, taking each accept from AWID a cycle later
  logic       accepted;
  logic       record_taken;
  logic [1:0] record_lagging;
  logic [1:0] record_waiting;
  logic       record_was_waiting;

  assign record_taken   = accepted && awid == AXI_ID_W'(RecordClient);
  assign record_waiting = record_lagging - 2'(record_taken);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= 1'b0;
      record_lagging <= '0;
      record_was_waiting <= 1'b0;
    end else begin
      accepted <= aw_accept;
      record_lagging <= record_waiting +
          2'(client_aw_valid[RecordClient] && client_aw_ready[RecordClient]);
      record_was_waiting <= record_waiting != '0;
    end
  end

  // Excuse a record stall after an AW offered while an earlier record W beat was still open, until
  // every open beat is taken. The completion writer never does this, but the finalize testbench
  // client does it on purpose. Two open bursts fit in the slot and four in the order FIFO.
  logic [2:0] record_open;
  logic       record_early;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_open  <= '0;
      record_early <= 1'b0;
    end else begin
      record_open <= record_open +
          3'(client_aw_valid[RecordClient] && client_aw_ready[RecordClient]) -
          3'(client_w_valid[RecordClient] && client_w_ready[RecordClient] &&
             client_w[RecordClient][0]);
      if (client_aw_valid[RecordClient] && client_aw_ready[RecordClient] && record_open != '0) begin
        record_early <= 1'b1;
      end else if (record_open == '0) begin
        record_early <= 1'b0;
      end
    end
  end

  // Disable on the sampled reset as well. When rst_n rises in the same time step as a clock
  // edge, disable iff already sees it high while aw_ready is still sampled low from reset.
  assert_record_aw_ready :
  assert property (disable iff (!rst_n || !$sampled(
      rst_n
  ) || !$sampled(
      past_valid
  )) record_early || client_aw_ready[RecordClient])
  else $error("record client saw AW back-pressure without offering early");

  // Backpressure on every client, written out because a generate loop shares one point
  cover_output_aw_stall :
  cover property (client_aw_valid[OutputClient] && !client_aw_ready[OutputClient]);

  cover_output_w_stall :
  cover property (client_w_valid[OutputClient] && !client_w_ready[OutputClient]);

  // The record writer starts a record only once its previous W beat was taken, which needs the
  // previous AW out of the slot, so aw_ready never falls for it and the stall point cannot be hit.
  // The held point covers a record AW that waits in its slot instead.
  cover_record_aw_stall :
  cover property (client_aw_valid[RecordClient] && !client_aw_ready[RecordClient]);

  cover_record_aw_held :
  cover property (record_was_waiting && !record_taken);

  cover_record_w_stall :
  cover property (client_w_valid[RecordClient] && !client_w_ready[RecordClient]);

  cover_append_aw_stall :
  cover property (client_aw_valid[AppendClient] && !client_aw_ready[AppendClient]);

  cover_append_w_stall :
  cover property (client_w_valid[AppendClient] && !client_w_ready[AppendClient]);

  cover_copy_aw_stall :
  cover property (client_aw_valid[CopyClient] && !client_aw_ready[CopyClient]);

  cover_copy_w_stall :
  cover property (client_w_valid[CopyClient] && !client_w_ready[CopyClient]);

  cover_output_aw_drop :
  cover property (client_drop[OutputClient]);

  cover_copy_aw_drop :
  cover property (client_drop[CopyClient]);

endmodule
