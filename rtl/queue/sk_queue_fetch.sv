// Descriptor reads for the four rings

module sk_queue_fetch
  import sk_pkg::*;
  import sk_queue_pkg::DESC_AHEAD;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic           [QUEUES-1:0]             request,
    input  logic           [QUEUES-1:0][ADDR_W-1:0] request_addr,
    output logic           [QUEUES-1:0]             issue,
    output logic           [QUEUES-1:0]             load_valid,
    output logic           [DATA_W-1:0]             load_data,
    output logic                                    load_error,
    output logic                                    busy,
           sk_rd_if.client                          desc_rd
);

  // Every ring may have DESC_AHEAD reads in flight on the in-order control read ID
  localparam int OrderDepth = QUEUES * DESC_AHEAD;
  localparam int OrderWidth = $clog2(OrderDepth + 1);

  logic [    QUEUES-1:0] grant;
  logic [   QUEUE_W-1:0] grant_index;
  logic                  slot_free;
  logic                  take;
  logic [   QUEUE_W-1:0] pending_queue;
  logic                  unused_order_ready;
  logic                  order_valid;
  logic [   QUEUE_W-1:0] order_queue;
  logic [OrderWidth-1:0] order_count;
  logic                  accepted;
  logic                  returned;

  // One request register shared round-robin by the rings
  sk_rr_arb #(
      .N(QUEUES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (take),
      .grant      (grant),
      .grant_index(grant_index)
  );

  assign slot_free = !desc_rd.req_valid || desc_rd.req_ready;
  assign take = slot_free && |request;
  assign issue = take ? grant : '0;
  assign accepted = desc_rd.req_valid && desc_rd.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_rd.req_valid <= 1'b0;
    end else if (slot_free) begin
      desc_rd.req_valid <= |request;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      desc_rd.req_addr <= request_addr[grant_index];
      pending_queue <= grant_index;
    end
  end

  assign desc_rd.req_beats = BEATS_W'(1);

  // Keep descriptor reads, which belong to no job
  assign desc_rd.req_ctx = '0;
  assign desc_rd.req_cancel = '0;

  // Ring of every accepted read, answered in order
  sk_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(OrderDepth)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accepted),
      .in_ready (unused_order_ready),
      .in_data  (pending_queue),
      .out_valid(order_valid),
      .out_ready(returned),
      .out_data (order_queue),
      .count    (order_count)
  );

  // Every read has its FIFO entry reserved, so responses are taken whenever out of reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_rd.rsp_ready <= 1'b0;
    end else begin
      desc_rd.rsp_ready <= 1'b1;
    end
  end
  assign returned = desc_rd.rsp_valid && desc_rd.rsp_last;

  always_comb begin
    load_valid = '0;
    if (returned && order_valid) begin
      load_valid[order_queue] = 1'b1;
    end
  end

  assign load_data = desc_rd.rsp_data;
  assign load_error = desc_rd.rsp_error;
  assign busy = desc_rd.req_valid || order_count != '0;

endmodule
