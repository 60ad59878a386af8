// KV fetch AXI read port

module sk_kv_fetch_port
  import sk_pkg::*;
  import sk_kv_fetch_pkg::SIDE_REQUESTS;
#(
    parameter logic [AXI_ID_W-1:0] SIDE_ID = RD_ID_CONTROL
) (
    input  logic                              clk,
    input  logic                              rst_n,
           sk_axi_rd_if.master                axi,
    input  logic                              kv_valid,
    input  logic               [AXI_ID_W-1:0] kv_id,
    input  logic               [  ADDR_W-1:0] kv_addr,
    input  logic               [         7:0] kv_len,
    output logic                              kv_taken,
    input  logic                              side_valid,
    input  logic               [  ADDR_W-1:0] side_addr,
    input  logic               [         7:0] side_len,
    output logic                              side_taken,
    output logic                              r_kv_valid,
    output logic                              r_side_valid,
    output logic               [AXI_ID_W-1:0] r_id,
    output logic               [  DATA_W-1:0] r_data,
    output logic                              r_error,
    output logic                              r_last,
    output logic                              read_beat,
    output logic                              idle
);

  localparam int OutstandingWidth = $clog2(KV_IDS + SIDE_REQUESTS + 1);

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [7:0]          len;
  } address_t;

  logic     [1:0] grant;
  logic           grant_index;
  logic           slice_ready;
  logic           address_free;
  logic           side_offer;
  logic           push;
  address_t       offer;
  address_t       held;
  logic           r_valid;

  // Share the address channel between bursts and side reads
  // A side read enters the slice only when it goes straight onto AR. In the skid register it
  // could no longer be cancelled, and a failed job or command must not offer it later.
  assign address_free = !axi.arvalid || axi.arready;
  assign side_offer = side_valid && address_free;
  assign push = grant_index ? side_offer : kv_valid;

  sk_rr_arb #(
      .N(2)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    ({side_valid, kv_valid}),
      .advance    (slice_ready && push),
      .grant      (grant),
      .grant_index(grant_index)
  );

  assign kv_taken = grant[0] && slice_ready;
  assign side_taken = grant[1] && slice_ready && address_free;
  assign offer = grant_index ?
      '{id: SIDE_ID, addr: side_addr, len: side_len} :
      '{id: kv_id, addr: kv_addr, len: kv_len};

  sk_reg_slice #(
      .WIDTH($bits(address_t))
  ) u_address (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (slice_ready),
      .in_data  (offer),
      .out_valid(axi.arvalid),
      .out_ready(axi.arready),
      .out_data (held)
  );

  assign axi.arid = held.id;
  assign axi.araddr = held.addr;
  assign axi.arlen = held.len;
  assign axi.arsize = AXI_SIZE_64B;
  assign axi.arburst = AXI_BURST_INCR;
  assign axi.arlock = 1'b0;
  assign axi.arcache = AXI_CACHE;
  assign axi.arprot = AXI_PROT;

  // Space is reserved before every read, so RREADY stays high out of reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi.rready <= 1'b0;
      r_valid <= 1'b0;
      read_beat <= 1'b0;
    end else begin
      axi.rready <= 1'b1;
      r_valid <= axi.rvalid && axi.rready;
      read_beat <= axi.rvalid && axi.rready;
    end
  end

  always_ff @(posedge clk) begin
    if (axi.rvalid && axi.rready) begin
      r_id <= axi.rid;
      r_data <= axi.rdata;
      r_error <= axi.rresp != AXI_RESP_OKAY;
      r_last <= axi.rlast;
    end
  end

  // Count bursts in flight for the idle status
  logic [OutstandingWidth-1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OutstandingWidth'(axi.arvalid && axi.arready) -
          OutstandingWidth'(axi.rvalid && axi.rready && axi.rlast);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle <= 1'b1;
    end else begin
      idle <= outstanding == '0 && !axi.arvalid && !kv_valid && !side_valid;
    end
  end

  assign r_kv_valid   = r_valid && r_id < AXI_ID_W'(KV_IDS);
  assign r_side_valid = r_valid && r_id == SIDE_ID;

endmodule
