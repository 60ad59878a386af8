// Samarkand-PAE top level

module sk_top
  import sk_pkg::*;
#(
    parameter int LANES = 512,
    parameter int MAX_HEAD_DIM = 256,
    parameter int MAX_BURSTS = 8,
    parameter int BTC_ENTRIES = 256
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // AXI4 read master 0
    output logic [AXI_ID_W-1:0] axi_r0_arid,
    output logic [  ADDR_W-1:0] axi_r0_araddr,
    output logic [         7:0] axi_r0_arlen,
    output logic [         2:0] axi_r0_arsize,
    output logic [         1:0] axi_r0_arburst,
    output logic                axi_r0_arlock,
    output logic [         3:0] axi_r0_arcache,
    output logic [         2:0] axi_r0_arprot,
    output logic                axi_r0_arvalid,
    input  logic                axi_r0_arready,
    input  logic [AXI_ID_W-1:0] axi_r0_rid,
    input  logic [  DATA_W-1:0] axi_r0_rdata,
    input  logic [         1:0] axi_r0_rresp,
    input  logic                axi_r0_rlast,
    input  logic                axi_r0_rvalid,
    output logic                axi_r0_rready,

    // AXI4 read master 1
    output logic [AXI_ID_W-1:0] axi_r1_arid,
    output logic [  ADDR_W-1:0] axi_r1_araddr,
    output logic [         7:0] axi_r1_arlen,
    output logic [         2:0] axi_r1_arsize,
    output logic [         1:0] axi_r1_arburst,
    output logic                axi_r1_arlock,
    output logic [         3:0] axi_r1_arcache,
    output logic [         2:0] axi_r1_arprot,
    output logic                axi_r1_arvalid,
    input  logic                axi_r1_arready,
    input  logic [AXI_ID_W-1:0] axi_r1_rid,
    input  logic [  DATA_W-1:0] axi_r1_rdata,
    input  logic [         1:0] axi_r1_rresp,
    input  logic                axi_r1_rlast,
    input  logic                axi_r1_rvalid,
    output logic                axi_r1_rready,

    // AXI4 write master
    output logic [AXI_ID_W-1:0] axi_w_awid,
    output logic [  ADDR_W-1:0] axi_w_awaddr,
    output logic [         7:0] axi_w_awlen,
    output logic [         2:0] axi_w_awsize,
    output logic [         1:0] axi_w_awburst,
    output logic                axi_w_awlock,
    output logic [         3:0] axi_w_awcache,
    output logic [         2:0] axi_w_awprot,
    output logic                axi_w_awvalid,
    input  logic                axi_w_awready,
    output logic [  DATA_W-1:0] axi_w_wdata,
    output logic [  STRB_W-1:0] axi_w_wstrb,
    output logic                axi_w_wlast,
    output logic                axi_w_wvalid,
    input  logic                axi_w_wready,
    input  logic [AXI_ID_W-1:0] axi_w_bid,
    input  logic [         1:0] axi_w_bresp,
    input  logic                axi_w_bvalid,
    output logic                axi_w_bready,

    output logic irq
);

  localparam int ROWS_PAR = LANES / 64;

  // Unit interfaces
  sk_cfg_if cfg ();
  sk_stat_if stat ();
  sk_axi_rd_if axi_r0 ();
  sk_axi_rd_if axi_r1 ();
  sk_axi_wr_if axi_w ();
  sk_rd_if desc_rd ();
  sk_rd_if line_rd ();
  sk_rd_if q_rd ();
  sk_rd_if new_rd ();
  sk_rd_if copy_rd ();
  sk_wr_if record_wr ();
  sk_wr_if append_wr ();
  sk_wr_if copy_wr ();
  sk_xlat_if xlat_fetch ();
  sk_xlat_if xlat_append ();
  sk_inval_if inval ();
  sk_dispatch_if dispatch ();
  sk_cmd_if cmd ();
  sk_ctx_if ctx_bus ();
  sk_event_if ev_fetch ();
  sk_event_if ev_decoder0 ();
  sk_event_if ev_decoder1 ();
  sk_event_if ev_append ();
  sk_event_if ev_finalize ();
  sk_event_if ev_store ();
  sk_beat_if beat_k ();
  sk_beat_if beat_v ();
  sk_elem_if elem_k ();
  sk_elem_if elem_v ();
  sk_fwd_if fwd_k ();
  sk_fwd_if fwd_v ();
  sk_qrd_if q_port ();
  sk_ml_if ml_softmax ();
  sk_ml_if ml_final ();
  sk_score_if #(.ROWS_PAR(ROWS_PAR)) score_bus ();
  sk_prow_if prow ();
  sk_orw_if #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .ROWS_PAR(ROWS_PAR)
  ) o_value ();
  sk_orw_if #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .ROWS_PAR(ROWS_PAR)
  ) o_final ();
  sk_done_if done ();

  // Flat AXI read port 0
  assign axi_r0_arid = axi_r0.arid;
  assign axi_r0_araddr = axi_r0.araddr;
  assign axi_r0_arlen = axi_r0.arlen;
  assign axi_r0_arsize = axi_r0.arsize;
  assign axi_r0_arburst = axi_r0.arburst;
  assign axi_r0_arlock = axi_r0.arlock;
  assign axi_r0_arcache = axi_r0.arcache;
  assign axi_r0_arprot = axi_r0.arprot;
  assign axi_r0_arvalid = axi_r0.arvalid;
  assign axi_r0.arready = axi_r0_arready;
  assign axi_r0.rid = axi_r0_rid;
  assign axi_r0.rdata = axi_r0_rdata;
  assign axi_r0.rresp = axi_r0_rresp;
  assign axi_r0.rlast = axi_r0_rlast;
  assign axi_r0.rvalid = axi_r0_rvalid;
  assign axi_r0_rready = axi_r0.rready;

  // Flat AXI read port 1
  assign axi_r1_arid = axi_r1.arid;
  assign axi_r1_araddr = axi_r1.araddr;
  assign axi_r1_arlen = axi_r1.arlen;
  assign axi_r1_arsize = axi_r1.arsize;
  assign axi_r1_arburst = axi_r1.arburst;
  assign axi_r1_arlock = axi_r1.arlock;
  assign axi_r1_arcache = axi_r1.arcache;
  assign axi_r1_arprot = axi_r1.arprot;
  assign axi_r1_arvalid = axi_r1.arvalid;
  assign axi_r1.arready = axi_r1_arready;
  assign axi_r1.rid = axi_r1_rid;
  assign axi_r1.rdata = axi_r1_rdata;
  assign axi_r1.rresp = axi_r1_rresp;
  assign axi_r1.rlast = axi_r1_rlast;
  assign axi_r1.rvalid = axi_r1_rvalid;
  assign axi_r1_rready = axi_r1.rready;

  // Flat AXI write port
  assign axi_w_awid = axi_w.awid;
  assign axi_w_awaddr = axi_w.awaddr;
  assign axi_w_awlen = axi_w.awlen;
  assign axi_w_awsize = axi_w.awsize;
  assign axi_w_awburst = axi_w.awburst;
  assign axi_w_awlock = axi_w.awlock;
  assign axi_w_awcache = axi_w.awcache;
  assign axi_w_awprot = axi_w.awprot;
  assign axi_w_awvalid = axi_w.awvalid;
  assign axi_w.awready = axi_w_awready;
  assign axi_w_wdata = axi_w.wdata;
  assign axi_w_wstrb = axi_w.wstrb;
  assign axi_w_wlast = axi_w.wlast;
  assign axi_w_wvalid = axi_w.wvalid;
  assign axi_w.wready = axi_w_wready;
  assign axi_w.bid = axi_w_bid;
  assign axi_w.bresp = axi_w_bresp;
  assign axi_w.bvalid = axi_w_bvalid;
  assign axi_w_bready = axi_w.bready;

  // Register bank
  sk_regs #(
      .LANES(LANES),
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .MAX_BURSTS(MAX_BURSTS),
      .BTC_ENTRIES(BTC_ENTRIES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .cfg(cfg.regs),
      .stat(stat.regs),
      .irq(irq)
  );

  // Queue manager and completion writer
  sk_queue_mgr #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_queue_mgr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.core),
      .stat(stat.queue),
      .desc_rd(desc_rd.client),
      .dispatch(dispatch.source),
      .cmd(cmd.source),
      .inval(inval.source),
      .ev_fetch(ev_fetch.sink),
      .ev_decoder0(ev_decoder0.sink),
      .ev_decoder1(ev_decoder1.sink),
      .ev_append(ev_append.sink),
      .ev_finalize(ev_finalize.sink),
      .ev_store(ev_store.sink),
      .record_wr(record_wr.client)
  );

  // Block-table walker
  sk_bt_walker #(
      .BTC_ENTRIES(BTC_ENTRIES)
  ) u_bt_walker (
      .clk(clk),
      .rst_n(rst_n),
      .xlat_fetch(xlat_fetch.server),
      .xlat_append(xlat_append.server),
      .inval(inval.sink),
      .line_rd(line_rd.client),
      .stat(stat.walker)
  );

  // KV fetch
  sk_kv_fetch #(
      .MAX_BURSTS  (MAX_BURSTS),
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_kv_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.core),
      .ctx(ctx_bus.user),
      .axi_r0(axi_r0.master),
      .axi_r1(axi_r1.master),
      .desc_rd(desc_rd.server),
      .line_rd(line_rd.server),
      .q_rd(q_rd.server),
      .new_rd(new_rd.server),
      .copy_rd(copy_rd.server),
      .xlat(xlat_fetch.client),
      .beat_k(beat_k.source),
      .beat_v(beat_v.source),
      .ev(ev_fetch.source),
      .stat(stat.fetch)
  );

  // Page decoders
  sk_page_decoder #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .PLANE(0)
  ) u_decoder_k (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_bus.user),
      .beat(beat_k.sink),
      .fwd(fwd_k.reader),
      .elem(elem_k.source),
      .ev(ev_decoder0.source)
  );

  sk_page_decoder #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .PLANE(1)
  ) u_decoder_v (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_bus.user),
      .beat(beat_v.sink),
      .fwd(fwd_v.reader),
      .elem(elem_v.source),
      .ev(ev_decoder1.source)
  );

  // Query and accumulator store
  sk_qo_store #(
      .LANES(LANES),
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_qo_store (
      .clk(clk),
      .rst_n(rst_n),
      .dispatch(dispatch.sink),
      .ctx(ctx_bus.store),
      .q_rd(q_rd.client),
      .q(q_port.store),
      .ml(ml_softmax.store),
      .ml_final(ml_final.store),
      .o(o_value.store),
      .o_final(o_final.store),
      .ev(ev_store.source)
  );

  // Score array
  sk_score_array #(
      .LANES(LANES),
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_score_array (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_bus.user),
      .k(elem_k.sink),
      .q(q_port.reader),
      .score(score_bus.source)
  );

  // Online softmax
  sk_softmax #(
      .LANES(LANES)
  ) u_softmax (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_bus.user),
      .score(score_bus.sink),
      .ml(ml_softmax.user),
      .prow(prow.source)
  );

  // Value array
  sk_value_array #(
      .LANES(LANES),
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_value_array (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_bus.user),
      .v(elem_v.sink),
      .prow(prow.sink),
      .o(o_value.user),
      .done(done.source)
  );

  // Tie off the unused write side of the finalize read ports
  assign ml_final.wr_enable = 1'b0;
  assign ml_final.wr_ctx = '0;
  assign ml_final.wr_row = '0;
  assign ml_final.wr_m = '0;
  assign ml_final.wr_l = '0;
  assign ml_final.wr_contributed = 1'b0;
  assign o_final.wr_enable = 1'b0;
  assign o_final.wr_ctx = '0;
  assign o_final.wr_addr = '0;
  assign o_final.wr_data = '0;

  // Finalize and write master
  sk_finalize #(
      .LANES(LANES),
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_finalize (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_bus.finalize),
      .done(done.sink),
      .o(o_final.reader),
      .ml(ml_final.reader),
      .wr_record(record_wr.server),
      .wr_append(append_wr.server),
      .wr_copy(copy_wr.cancel_server),
      .axi_w(axi_w.master),
      .ev(ev_finalize.source),
      .stat(stat.finalize)
  );

  // Append and page copy
  sk_append_copy #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_append_copy (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.core),
      .ctx(ctx_bus.append),
      .cmd(cmd.sink),
      .new_rd(new_rd.client),
      .copy_rd(copy_rd.client),
      .xlat(xlat_append.client),
      .wr_append(append_wr.client),
      .wr_copy(copy_wr.cancel_client),
      .fwd_k(fwd_k.buffer),
      .fwd_v(fwd_v.buffer),
      .ev(ev_append.source)
  );

endmodule
