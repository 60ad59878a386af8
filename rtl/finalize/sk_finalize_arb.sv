// Write master arbiter

module sk_finalize_arb
  import sk_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
           sk_wr_if.cancel_server output_wr,
           sk_wr_if.server        record_wr,
           sk_wr_if.server        append_wr,
           sk_wr_if.cancel_server copy_wr,
           sk_axi_wr_if.master    axi_w,
    output logic                  write_beat,
    output logic                  idle
);

  localparam int ClientWidth = $clog2(WR_CLIENTS);
  localparam int OrderDepth = 4;
  // Wide enough for the open bursts of every client together
  localparam int OutstandingWidth = 8;
  localparam int OutputClient = int'(WR_ID_OUTPUT);
  localparam int RecordClient = int'(WR_ID_COMPLETION);
  localparam int AppendClient = int'(WR_ID_APPEND);
  localparam int CopyClient = int'(WR_ID_COPY);

  typedef struct packed {
    logic [ADDR_W-1:0]  addr;
    logic [BEATS_W-1:0] beats;
  } address_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } data_t;

  // Gather the clients by write ID
  logic     [WR_CLIENTS-1:0] aw_valid;
  logic     [WR_CLIENTS-1:0] aw_ready;
  address_t                  aw_request[WR_CLIENTS];
  logic     [WR_CLIENTS-1:0] w_valid;
  logic     [WR_CLIENTS-1:0] w_ready;
  data_t                     w_beat    [WR_CLIENTS];
  logic     [WR_CLIENTS-1:0] b_valid;
  logic                      b_error;

  assign aw_valid[OutputClient] = output_wr.aw_valid;
  assign aw_request[OutputClient] = {output_wr.aw_addr, output_wr.aw_beats};
  assign w_valid[OutputClient] = output_wr.w_valid;
  assign w_beat[OutputClient] = {output_wr.w_data, output_wr.w_strb, output_wr.w_last};
  assign output_wr.aw_ready = aw_ready[OutputClient];
  assign output_wr.w_ready = w_ready[OutputClient];
  assign output_wr.b_valid = b_valid[OutputClient];
  assign output_wr.b_error = b_error;

  assign aw_valid[RecordClient] = record_wr.aw_valid;
  assign aw_request[RecordClient] = {record_wr.aw_addr, record_wr.aw_beats};
  assign w_valid[RecordClient] = record_wr.w_valid;
  assign w_beat[RecordClient] = {record_wr.w_data, record_wr.w_strb, record_wr.w_last};
  assign record_wr.aw_ready = aw_ready[RecordClient];
  assign record_wr.w_ready = w_ready[RecordClient];
  assign record_wr.b_valid = b_valid[RecordClient];
  assign record_wr.b_error = b_error;

  assign aw_valid[AppendClient] = append_wr.aw_valid;
  assign aw_request[AppendClient] = {append_wr.aw_addr, append_wr.aw_beats};
  assign w_valid[AppendClient] = append_wr.w_valid;
  assign w_beat[AppendClient] = {append_wr.w_data, append_wr.w_strb, append_wr.w_last};
  assign append_wr.aw_ready = aw_ready[AppendClient];
  assign append_wr.w_ready = w_ready[AppendClient];
  assign append_wr.b_valid = b_valid[AppendClient];
  assign append_wr.b_error = b_error;

  assign aw_valid[CopyClient] = copy_wr.aw_valid;
  assign aw_request[CopyClient] = {copy_wr.aw_addr, copy_wr.aw_beats};
  assign w_valid[CopyClient] = copy_wr.w_valid;
  assign w_beat[CopyClient] = {copy_wr.w_data, copy_wr.w_strb, copy_wr.w_last};
  assign copy_wr.aw_ready = aw_ready[CopyClient];
  assign copy_wr.w_ready = w_ready[CopyClient];
  assign copy_wr.b_valid = b_valid[CopyClient];
  assign copy_wr.b_error = b_error;

  // Hold each client's address in a register slice
  logic     [ WR_CLIENTS-1:0] held_valid;
  address_t                   held           [WR_CLIENTS];
  logic     [ WR_CLIENTS-1:0] cancel;
  logic     [ WR_CLIENTS-1:0] drop;
  logic     [ WR_CLIENTS-1:0] request;
  logic     [ WR_CLIENTS-1:0] slot_pop;
  logic     [ WR_CLIENTS-1:0] grant;
  logic     [ClientWidth-1:0] grant_index;
  logic                       aw_free;
  logic                       order_in_ready;
  logic                       aw_accept;

  for (genvar client = 0; client < WR_CLIENTS; client++) begin : g_client
    sk_reg_slice #(
        .WIDTH($bits(address_t))
    ) u_aw_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (aw_valid[client]),
        .in_ready (aw_ready[client]),
        .in_data  (aw_request[client]),
        .out_valid(held_valid[client]),
        .out_ready(slot_pop[client]),
        .out_data (held[client])
    );
  end

  // Drop the addresses still held while their client cancels
  // They have not been offered on AW, so a stopped job or command never offers them.
  always_comb begin
    cancel = '0;
    cancel[OutputClient] = output_wr.aw_cancel;
    cancel[CopyClient] = copy_wr.aw_cancel;
  end

  assign drop = held_valid & cancel;
  assign request = held_valid & ~cancel;
  assign slot_pop = (aw_accept ? grant : '0) | drop;

  // Report the fate of each held address to the cancelling clients
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      output_wr.aw_drop  <= 1'b0;
      output_wr.aw_offer <= 1'b0;
      copy_wr.aw_drop    <= 1'b0;
      copy_wr.aw_offer   <= 1'b0;
    end else begin
      output_wr.aw_drop  <= drop[OutputClient];
      output_wr.aw_offer <= aw_accept && grant[OutputClient];
      copy_wr.aw_drop    <= drop[CopyClient];
      copy_wr.aw_offer   <= aw_accept && grant[CopyClient];
    end
  end

  // Pick bursts round-robin
  sk_rr_arb #(
      .N(WR_CLIENTS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (aw_accept),
      .grant      (grant),
      .grant_index(grant_index)
  );

  assign aw_free   = !axi_w.awvalid || axi_w.awready;
  assign aw_accept = |request && aw_free && order_in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi_w.awvalid <= 1'b0;
    end else if (aw_accept) begin
      axi_w.awvalid <= 1'b1;
    end else if (axi_w.awready) begin
      axi_w.awvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_accept) begin
      axi_w.awid   <= AXI_ID_W'(grant_index);
      axi_w.awaddr <= held[grant_index].addr;
      axi_w.awlen  <= 8'(held[grant_index].beats - 1'b1);
    end
  end

  assign axi_w.awsize  = AXI_SIZE_64B;
  assign axi_w.awburst = AXI_BURST_INCR;
  assign axi_w.awlock  = 1'b0;
  assign axi_w.awcache = AXI_CACHE;
  assign axi_w.awprot  = AXI_PROT;

  // Send W beats in address order, one whole burst at a time
  logic                            order_valid;
  logic                            order_pop;
  logic [         ClientWidth-1:0] owner;
  logic                            w_take;
  logic                            slice_in_ready;
  // The order queue is sized by its own ready, so its count is only for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(OrderDepth+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_fifo #(
      .WIDTH(ClientWidth),
      .DEPTH(OrderDepth)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_accept),
      .in_ready (order_in_ready),
      .in_data  (grant_index),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (owner),
      .count    (order_count)
  );

  assign w_take = order_valid && w_valid[owner] && slice_in_ready;
  assign order_pop = w_take && w_beat[owner].last;

  always_comb begin
    for (int client = 0; client < WR_CLIENTS; client++) begin
      w_ready[client] = order_valid && owner == ClientWidth'(client) && slice_in_ready;
    end
  end

  sk_reg_slice #(
      .WIDTH($bits(data_t))
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_valid && w_valid[owner]),
      .in_ready (slice_in_ready),
      .in_data  (w_beat[owner]),
      .out_valid(axi_w.wvalid),
      .out_ready(axi_w.wready),
      .out_data ({axi_w.wdata, axi_w.wstrb, axi_w.wlast})
  );

  // Route write responses by ID
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi_w.bready <= 1'b0;
      b_valid <= '0;
      write_beat <= 1'b0;
    end else begin
      axi_w.bready <= 1'b1;
      for (int client = 0; client < WR_CLIENTS; client++) begin
        b_valid[client] <= axi_w.bvalid && axi_w.bready && axi_w.bid == AXI_ID_W'(client);
      end
      write_beat <= axi_w.wvalid && axi_w.wready;
    end
  end

  always_ff @(posedge clk) begin
    if (axi_w.bvalid) begin
      b_error <= axi_w.bresp != AXI_RESP_OKAY;
    end
  end

  // Count bursts in flight for the idle status
  logic [OutstandingWidth-1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OutstandingWidth'(axi_w.awvalid && axi_w.awready) -
          OutstandingWidth'(axi_w.bvalid && axi_w.bready);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle <= 1'b1;
    end else begin
      idle <= outstanding == '0 && !axi_w.awvalid && !axi_w.wvalid && held_valid == '0;
    end
  end

endmodule
