// Finalize synthesis wrapper

module sk_syn_finalize
  import sk_pkg::*;
#(
    parameter int LANES = 512,
    parameter int MAX_HEAD_DIM = 256,
    localparam int RowsPar = LANES / 64,
    localparam int OWordWidth = RowsPar * 2 * FP32_W,
    localparam int OAddressWidth = $clog2(MAX_ROWS / RowsPar * MAX_HEAD_DIM / 2)
) (
    input logic clk,
    input logic rst_n,

    // Context state
    input sk_ctx_t ctx_ctx[CONTEXTS],
    output logic ctx_release_valid,
    output logic [CTX_W-1:0] ctx_release_ctx,

    // Tile completion
    input logic done_valid,
    input logic [CTX_W-1:0] done_ctx,
    output logic done_ready,

    // Accumulator port
    output logic o_rd_enable,
    output logic [CTX_W-1:0] o_rd_ctx,
    output logic [OAddressWidth-1:0] o_rd_addr,
    input logic [OWordWidth-1:0] o_rd_data,

    // Running max and sum
    output logic ml_rd_enable,
    output logic [CTX_W-1:0] ml_rd_ctx,
    output logic [ROW_W-1:0] ml_rd_row,
    input logic [FP32_W-1:0] ml_rd_m,
    input logic [FP32_W-1:0] ml_rd_l,
    input logic ml_rd_contributed,

    // Record writes
    input logic wr_record_aw_valid,
    input logic [ADDR_W-1:0] wr_record_aw_addr,
    input logic [BEATS_W-1:0] wr_record_aw_beats,
    output logic wr_record_aw_ready,
    input logic wr_record_w_valid,
    input logic [DATA_W-1:0] wr_record_w_data,
    input logic [STRB_W-1:0] wr_record_w_strb,
    input logic wr_record_w_last,
    output logic wr_record_w_ready,
    output logic wr_record_b_valid,
    output logic wr_record_b_error,

    // Append writes
    input logic wr_append_aw_valid,
    input logic [ADDR_W-1:0] wr_append_aw_addr,
    input logic [BEATS_W-1:0] wr_append_aw_beats,
    output logic wr_append_aw_ready,
    input logic wr_append_w_valid,
    input logic [DATA_W-1:0] wr_append_w_data,
    input logic [STRB_W-1:0] wr_append_w_strb,
    input logic wr_append_w_last,
    output logic wr_append_w_ready,
    output logic wr_append_b_valid,
    output logic wr_append_b_error,

    // Copy writes
    input logic wr_copy_aw_valid,
    input logic [ADDR_W-1:0] wr_copy_aw_addr,
    input logic [BEATS_W-1:0] wr_copy_aw_beats,
    output logic wr_copy_aw_ready,
    input logic wr_copy_w_valid,
    input logic [DATA_W-1:0] wr_copy_w_data,
    input logic [STRB_W-1:0] wr_copy_w_strb,
    input logic wr_copy_w_last,
    output logic wr_copy_w_ready,
    output logic wr_copy_b_valid,
    output logic wr_copy_b_error,
    input logic wr_copy_aw_cancel,
    output logic wr_copy_aw_drop,
    output logic wr_copy_aw_offer,

    // AXI4 write master
    output logic [AXI_ID_W-1:0] axi_w_awid,
    output logic [ADDR_W-1:0] axi_w_awaddr,
    output logic [7:0] axi_w_awlen,
    output logic [2:0] axi_w_awsize,
    output logic [1:0] axi_w_awburst,
    output logic axi_w_awlock,
    output logic [3:0] axi_w_awcache,
    output logic [2:0] axi_w_awprot,
    output logic axi_w_awvalid,
    input logic axi_w_awready,
    output logic [DATA_W-1:0] axi_w_wdata,
    output logic [STRB_W-1:0] axi_w_wstrb,
    output logic axi_w_wlast,
    output logic axi_w_wvalid,
    input logic axi_w_wready,
    input logic [AXI_ID_W-1:0] axi_w_bid,
    input logic [1:0] axi_w_bresp,
    input logic axi_w_bvalid,
    output logic axi_w_bready,

    // Events
    output logic ev_valid,
    output logic [JOB_W-1:0] ev_job,
    output sk_event_e ev_kind,
    output sk_status_e ev_status,
    output logic [63:0] ev_data,

    // Status and counters
    output logic stat_write_beat
);

  // Unit interfaces
  sk_ctx_if ctx_if ();
  sk_done_if done_if ();
  sk_orw_if #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .ROWS_PAR(RowsPar)
  ) o_if ();
  sk_ml_if ml_if ();
  sk_wr_if wr_record_if ();
  sk_wr_if wr_append_if ();
  sk_wr_if wr_copy_if ();
  sk_axi_wr_if axi_w_if ();
  sk_event_if ev_if ();
  sk_stat_if stat_if ();

  // Connect context state
  assign ctx_if.ctx = ctx_ctx;
  assign ctx_release_valid = ctx_if.release_valid;
  assign ctx_release_ctx = ctx_if.release_ctx;

  // Connect tile completion
  assign done_if.valid = done_valid;
  assign done_if.ctx = done_ctx;
  assign done_ready = done_if.ready;

  // Connect accumulator port
  assign o_rd_enable = o_if.rd_enable;
  assign o_rd_ctx = o_if.rd_ctx;
  assign o_rd_addr = o_if.rd_addr;
  assign o_if.rd_data = o_rd_data;

  // Connect running max and sum
  assign ml_rd_enable = ml_if.rd_enable;
  assign ml_rd_ctx = ml_if.rd_ctx;
  assign ml_rd_row = ml_if.rd_row;
  assign ml_if.rd_m = ml_rd_m;
  assign ml_if.rd_l = ml_rd_l;
  assign ml_if.rd_contributed = ml_rd_contributed;

  // Connect record writes
  assign wr_record_if.aw_valid = wr_record_aw_valid;
  assign wr_record_if.aw_addr = wr_record_aw_addr;
  assign wr_record_if.aw_beats = wr_record_aw_beats;
  assign wr_record_aw_ready = wr_record_if.aw_ready;
  assign wr_record_if.w_valid = wr_record_w_valid;
  assign wr_record_if.w_data = wr_record_w_data;
  assign wr_record_if.w_strb = wr_record_w_strb;
  assign wr_record_if.w_last = wr_record_w_last;
  assign wr_record_w_ready = wr_record_if.w_ready;
  assign wr_record_b_valid = wr_record_if.b_valid;
  assign wr_record_b_error = wr_record_if.b_error;

  // Connect append writes
  assign wr_append_if.aw_valid = wr_append_aw_valid;
  assign wr_append_if.aw_addr = wr_append_aw_addr;
  assign wr_append_if.aw_beats = wr_append_aw_beats;
  assign wr_append_aw_ready = wr_append_if.aw_ready;
  assign wr_append_if.w_valid = wr_append_w_valid;
  assign wr_append_if.w_data = wr_append_w_data;
  assign wr_append_if.w_strb = wr_append_w_strb;
  assign wr_append_if.w_last = wr_append_w_last;
  assign wr_append_w_ready = wr_append_if.w_ready;
  assign wr_append_b_valid = wr_append_if.b_valid;
  assign wr_append_b_error = wr_append_if.b_error;

  // Connect copy writes
  assign wr_copy_if.aw_valid = wr_copy_aw_valid;
  assign wr_copy_if.aw_addr = wr_copy_aw_addr;
  assign wr_copy_if.aw_beats = wr_copy_aw_beats;
  assign wr_copy_aw_ready = wr_copy_if.aw_ready;
  assign wr_copy_if.w_valid = wr_copy_w_valid;
  assign wr_copy_if.w_data = wr_copy_w_data;
  assign wr_copy_if.w_strb = wr_copy_w_strb;
  assign wr_copy_if.w_last = wr_copy_w_last;
  assign wr_copy_w_ready = wr_copy_if.w_ready;
  assign wr_copy_b_valid = wr_copy_if.b_valid;
  assign wr_copy_b_error = wr_copy_if.b_error;
  assign wr_copy_if.aw_cancel = wr_copy_aw_cancel;
  assign wr_copy_aw_drop = wr_copy_if.aw_drop;
  assign wr_copy_aw_offer = wr_copy_if.aw_offer;

  // Connect AXI4 write master
  assign axi_w_awid = axi_w_if.awid;
  assign axi_w_awaddr = axi_w_if.awaddr;
  assign axi_w_awlen = axi_w_if.awlen;
  assign axi_w_awsize = axi_w_if.awsize;
  assign axi_w_awburst = axi_w_if.awburst;
  assign axi_w_awlock = axi_w_if.awlock;
  assign axi_w_awcache = axi_w_if.awcache;
  assign axi_w_awprot = axi_w_if.awprot;
  assign axi_w_awvalid = axi_w_if.awvalid;
  assign axi_w_if.awready = axi_w_awready;
  assign axi_w_wdata = axi_w_if.wdata;
  assign axi_w_wstrb = axi_w_if.wstrb;
  assign axi_w_wlast = axi_w_if.wlast;
  assign axi_w_wvalid = axi_w_if.wvalid;
  assign axi_w_if.wready = axi_w_wready;
  assign axi_w_if.bid = axi_w_bid;
  assign axi_w_if.bresp = axi_w_bresp;
  assign axi_w_if.bvalid = axi_w_bvalid;
  assign axi_w_bready = axi_w_if.bready;

  // Connect events
  assign ev_valid = ev_if.valid;
  assign ev_job = ev_if.job;
  assign ev_kind = ev_if.kind;
  assign ev_status = ev_if.status;
  assign ev_data = ev_if.data;

  // Connect status and counters
  assign stat_write_beat = stat_if.write_beat;

  // Instantiate the unit
  sk_finalize #(
      .LANES(LANES),
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_finalize (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_if.finalize),
      .done(done_if.sink),
      .o(o_if.reader),
      .ml(ml_if.reader),
      .wr_record(wr_record_if.server),
      .wr_append(wr_append_if.server),
      .wr_copy(wr_copy_if.cancel_server),
      .axi_w(axi_w_if.master),
      .ev(ev_if.source),
      .stat(stat_if.finalize)
  );

endmodule
