// KV fetch in-order read channel for control or copy clients

module sk_kv_fetch_side
  import sk_pkg::*;
  import sk_kv_fetch_pkg::*;
#(
    parameter int CLIENTS = 4,
    parameter int BUFFER_BEATS = 128,
    localparam int ClientWidth = (CLIENTS > 1) ? $clog2(CLIENTS) : 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [ CLIENTS-1:0] req_valid,
    output logic [ CLIENTS-1:0] req_ready,
    input  logic [  ADDR_W-1:0] req_addr  [CLIENTS],
    input  logic [ BEATS_W-1:0] req_beats [CLIENTS],
    input  logic [   CTX_W-1:0] req_ctx   [CLIENTS],
    input  logic [CONTEXTS-1:0] req_cancel[CLIENTS],
    output logic [ CLIENTS-1:0] rsp_valid,
    input  logic [ CLIENTS-1:0] rsp_ready,
    output logic [  DATA_W-1:0] rsp_data,
    output logic                rsp_last,
    output logic                rsp_error,
    output logic [ CLIENTS-1:0] rsp_drop,
    output logic                ar_valid,
    output logic [  ADDR_W-1:0] ar_addr,
    output logic [         7:0] ar_len,
    input  logic                ar_taken,
    input  logic                r_valid,
    input  logic [  DATA_W-1:0] r_data,
    input  logic                r_error,
    input  logic                r_last
);

  localparam int RequestWidth = CTX_W + ADDR_W + BEATS_W;
  localparam int CreditWidth = $clog2(BUFFER_BEATS + 1);
  localparam int BufferWidth = DATA_W + 2 + ClientWidth;

  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [ADDR_W-1:0]  addr;
    logic [BEATS_W-1:0] beats;
  } side_request_t;

  side_request_t                               request       [CLIENTS];
  logic          [                CLIENTS-1:0] request_valid;
  logic          [                CLIENTS-1:0] request_take;
  logic          [                CLIENTS-1:0] request_live;
  logic          [                CLIENTS-1:0] cancelled;
  logic          [                CLIENTS-1:0] drop;
  logic          [            CreditWidth-1:0] reads_out     [CLIENTS];
  logic          [                CLIENTS-1:0] grant;
  logic          [            ClientWidth-1:0] grant_index;
  logic          [                 ADDR_W-1:0] granted_addr;
  logic          [                BEATS_W-1:0] granted_beats;
  logic          [            CreditWidth-1:0] credits;
  logic                                        route_ready;
  logic          [            ClientWidth-1:0] route_client;
  logic          [            ClientWidth-1:0] beat_client;
  logic                                        buffer_valid;
  logic          [            BufferWidth-1:0] buffer_data;
  logic                                        pop;
  // Space is reserved before every read and every beat belongs to a read in the route FIFO,
  // so these flow-control outputs carry nothing new
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                        route_valid;
  logic                                        buffer_ready;
  logic          [ $clog2(BUFFER_BEATS+1)-1:0] buffer_count;
  logic          [$clog2(SIDE_REQUESTS+1)-1:0] route_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register each client request
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    sk_reg_slice #(
        .WIDTH(RequestWidth)
    ) u_request (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (req_valid[client]),
        .in_ready (req_ready[client]),
        .in_data  ({req_ctx[client], req_addr[client], req_beats[client]}),
        .out_valid(request_valid[client]),
        .out_ready(request_take[client]),
        .out_data (request[client])
    );
  end

  // Drop cancelled requests without an address
  // A drop waits until every earlier read of its client has returned, so the client sees it in
  // request order. Credits are only reserved at the address, so a drop leaves them alone.
  for (genvar client = 0; client < CLIENTS; client++) begin : g_drop
    assign cancelled[client] = req_cancel[client][request[client].ctx];
    assign request_live[client] = request_valid[client] && !cancelled[client];
    assign drop[client] = request_valid[client] && cancelled[client] && reads_out[client] == '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        reads_out[client] <= '0;
        rsp_drop[client]  <= 1'b0;
      end else begin
        reads_out[client] <= reads_out[client] + CreditWidth'(ar_taken && grant[client]) -
            CreditWidth'(pop && rsp_last && beat_client == ClientWidth'(client));
        rsp_drop[client] <= drop[client];
      end
    end
  end

  // Issue round-robin, only with buffer space for every beat
  sk_rr_arb #(
      .N(CLIENTS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request_live),
      .advance    (ar_taken),
      .grant      (grant),
      .grant_index(grant_index)
  );

  assign granted_addr = request[grant_index].addr;
  assign granted_beats = request[grant_index].beats;
  assign ar_valid = |request_live && route_ready && CreditWidth'(granted_beats) <= credits;
  assign ar_addr = granted_addr;
  assign ar_len = 8'(granted_beats - 1'b1);
  assign request_take = (ar_taken ? grant : '0) | drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= CreditWidth'(BUFFER_BEATS);
    end else begin
      credits <= credits - (ar_taken ? CreditWidth'(granted_beats) : '0) + CreditWidth'(pop);
    end
  end

  // Tag each returned beat with the owner of the oldest read, since reads return in order
  sk_fifo #(
      .WIDTH(ClientWidth),
      .DEPTH(SIDE_REQUESTS)
  ) u_route (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_taken),
      .in_ready (route_ready),
      .in_data  (grant_index),
      .out_valid(route_valid),
      .out_ready(r_valid && r_last),
      .out_data (route_client),
      .count    (route_count)
  );

  // Buffer response beats
  sk_fifo_ram #(
      .WIDTH(BufferWidth),
      .DEPTH(BUFFER_BEATS)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_valid),
      .in_ready (buffer_ready),
      .in_data  ({r_data, r_error, r_last, route_client}),
      .out_valid(buffer_valid),
      .out_ready(pop),
      .out_data (buffer_data),
      .count    (buffer_count)
  );

  assign rsp_data = buffer_data[BufferWidth-1:ClientWidth+2];
  assign rsp_error = buffer_data[ClientWidth+1];
  assign rsp_last = buffer_data[ClientWidth];
  assign beat_client = buffer_data[ClientWidth-1:0];
  assign pop = buffer_valid && rsp_ready[beat_client];

  always_comb begin
    rsp_valid = '0;
    rsp_valid[beat_client] = buffer_valid;
  end

endmodule
