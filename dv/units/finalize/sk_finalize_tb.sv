// Finalize test harness

module sk_finalize_tb
  import sk_pkg::*;
#(
    parameter int LANES = 512,
    parameter int MAX_HEAD_DIM = 256,
    localparam int RowsPar = LANES / 64,
    localparam int WordWidth = RowsPar * 2 * FP32_W,
    localparam int AddressWidth = $clog2(MAX_ROWS / RowsPar * MAX_HEAD_DIM / 2),
    localparam int Clients = WR_CLIENTS - 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [    CONTEXTS-1:0]              ctx_valid,
    input  logic [    CONTEXTS-1:0]              ctx_kill,
    input  logic [        JOBS-1:0]              job_kill,
    input  logic [    CONTEXTS-1:0][  JOB_W-1:0] ctx_job,
    input  logic [    CONTEXTS-1:0][ ROWS_W-1:0] ctx_rows,
    input  logic [    CONTEXTS-1:0][        1:0] ctx_head_dim,
    input  logic [    CONTEXTS-1:0][ ADDR_W-1:0] ctx_out_addr,
    input  logic [    CONTEXTS-1:0][ ADDR_W-1:0] ctx_lse_addr,
    input  logic [    CONTEXTS-1:0][ FP32_W-1:0] ctx_v_scale,
    output logic                                 release_valid,
    output logic [       CTX_W-1:0]              release_ctx,
    input  logic                                 done_valid,
    output logic                                 done_ready,
    input  logic [       CTX_W-1:0]              done_ctx,
    input  logic                                 o_load,
    input  logic [       CTX_W-1:0]              o_load_ctx,
    input  logic [AddressWidth-1:0]              o_load_addr,
    input  logic [   WordWidth-1:0]              o_load_data,
    input  logic                                 ml_load,
    input  logic [       CTX_W-1:0]              ml_load_ctx,
    input  logic [       ROW_W-1:0]              ml_load_row,
    input  logic [      FP32_W-1:0]              ml_load_m,
    input  logic [      FP32_W-1:0]              ml_load_l,
    input  logic                                 ml_load_contributed,
    output logic                                 o_rd_enable,
    output logic [       CTX_W-1:0]              o_rd_ctx,
    output logic                                 ml_rd_enable,
    output logic [       CTX_W-1:0]              ml_rd_ctx,
    input  logic [     Clients-1:0]              cl_aw_valid,
    output logic [     Clients-1:0]              cl_aw_ready,
    input  logic [     Clients-1:0][ ADDR_W-1:0] cl_aw_addr,
    input  logic [     Clients-1:0][BEATS_W-1:0] cl_aw_beats,
    input  logic [     Clients-1:0]              cl_w_valid,
    output logic [     Clients-1:0]              cl_w_ready,
    input  logic [     Clients-1:0][ DATA_W-1:0] cl_w_data,
    input  logic [     Clients-1:0][ STRB_W-1:0] cl_w_strb,
    input  logic [     Clients-1:0]              cl_w_last,
    output logic [     Clients-1:0]              cl_b_valid,
    output logic [     Clients-1:0]              cl_b_error,
    input  logic                                 copy_aw_cancel,
    output logic                                 copy_aw_drop,
    output logic                                 output_aw_drop,
    output logic [    AXI_ID_W-1:0]              awid,
    output logic [      ADDR_W-1:0]              awaddr,
    output logic [             7:0]              awlen,
    output logic [             2:0]              awsize,
    output logic [             1:0]              awburst,
    output logic                                 awlock,
    output logic [             3:0]              awcache,
    output logic [             2:0]              awprot,
    output logic                                 awvalid,
    input  logic                                 awready,
    output logic [      DATA_W-1:0]              wdata,
    output logic [      STRB_W-1:0]              wstrb,
    output logic                                 wlast,
    output logic                                 wvalid,
    input  logic                                 wready,
    input  logic [    AXI_ID_W-1:0]              bid,
    input  logic [             1:0]              bresp,
    input  logic                                 bvalid,
    output logic                                 bready,
    output logic                                 ev_valid,
    output logic [       JOB_W-1:0]              ev_job,
    output logic [             2:0]              ev_kind,
    output logic [             7:0]              ev_status,
    output logic [            63:0]              ev_data,
    output logic                                 write_beat,
    output logic                                 write_idle
);

  sk_ctx_if ctx_bus ();
  sk_done_if done_bus ();
  sk_orw_if #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .ROWS_PAR(RowsPar)
  ) o_bus ();
  sk_ml_if ml_bus ();
  sk_wr_if record_bus ();
  sk_wr_if append_bus ();
  sk_wr_if copy_bus ();
  sk_axi_wr_if axi_bus ();
  sk_event_if ev_bus ();
  sk_stat_if stat_bus ();

  // Context state
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    always_comb begin
      ctx_bus.ctx[c] = '0;
      ctx_bus.ctx[c].valid = ctx_valid[c];
      ctx_bus.ctx[c].q_ready = ctx_valid[c];
      ctx_bus.ctx[c].kill = ctx_kill[c];
      ctx_bus.ctx[c].job.job = ctx_job[c];
      ctx_bus.ctx[c].job.rows = ctx_rows[c];
      ctx_bus.ctx[c].job.head_dim = sk_head_dim_e'(ctx_head_dim[c]);
      ctx_bus.ctx[c].job.out_addr = ctx_out_addr[c];
      ctx_bus.ctx[c].job.lse_addr = ctx_lse_addr[c];
      ctx_bus.ctx[c].job.v_scale = ctx_v_scale[c];
    end
  end

  assign ctx_bus.append_busy = '0;
  assign ctx_bus.job_kill = job_kill;
  assign release_valid = ctx_bus.release_valid;
  assign release_ctx = ctx_bus.release_ctx;

  assign done_bus.valid = done_valid;
  assign done_bus.ctx = done_ctx;
  assign done_ready = done_bus.ready;

  // Stand-in store with the real read latencies
  logic [WordWidth-1:0] o_memory      [CONTEXTS][1 << AddressWidth];
  logic [   FP32_W-1:0] m_memory      [CONTEXTS][         MAX_ROWS];
  logic [   FP32_W-1:0] l_memory      [CONTEXTS][         MAX_ROWS];
  logic                 contributed   [CONTEXTS][         MAX_ROWS];
  logic                 o_first_valid;
  logic [WordWidth-1:0] o_first;

  always_ff @(posedge clk) begin
    if (o_load) begin
      o_memory[o_load_ctx][o_load_addr] <= o_load_data;
    end
    if (ml_load) begin
      m_memory[ml_load_ctx][ml_load_row] <= ml_load_m;
      l_memory[ml_load_ctx][ml_load_row] <= ml_load_l;
      contributed[ml_load_ctx][ml_load_row] <= ml_load_contributed;
    end
  end

  // Return a garbage word whenever no read was made, so a late sample shows
  always_ff @(posedge clk) begin
    o_first_valid <= o_bus.rd_enable;
    o_first <= o_memory[o_bus.rd_ctx][o_bus.rd_addr];
    o_bus.rd_data <= o_first_valid ? o_first : ~o_first;
    if (ml_bus.rd_enable) begin
      ml_bus.rd_m <= m_memory[ml_bus.rd_ctx][ml_bus.rd_row];
      ml_bus.rd_l <= l_memory[ml_bus.rd_ctx][ml_bus.rd_row];
      ml_bus.rd_contributed <= contributed[ml_bus.rd_ctx][ml_bus.rd_row];
    end else begin
      ml_bus.rd_m <= 32'h7FC0_0001;
      ml_bus.rd_l <= 32'hFFFF_FFFF;
      ml_bus.rd_contributed <= 1'b1;
    end
  end

  assign o_rd_enable = o_bus.rd_enable;
  assign o_rd_ctx = o_bus.rd_ctx;
  assign ml_rd_enable = ml_bus.rd_enable;
  assign ml_rd_ctx = ml_bus.rd_ctx;

  // Other write clients, driven by the test
  assign record_bus.aw_valid = cl_aw_valid[0];
  assign record_bus.aw_addr = cl_aw_addr[0];
  assign record_bus.aw_beats = cl_aw_beats[0];
  assign record_bus.w_valid = cl_w_valid[0];
  assign record_bus.w_data = cl_w_data[0];
  assign record_bus.w_strb = cl_w_strb[0];
  assign record_bus.w_last = cl_w_last[0];
  assign cl_aw_ready[0] = record_bus.aw_ready;
  assign cl_w_ready[0] = record_bus.w_ready;
  assign cl_b_valid[0] = record_bus.b_valid;
  assign cl_b_error[0] = record_bus.b_error;

  assign append_bus.aw_valid = cl_aw_valid[1];
  assign append_bus.aw_addr = cl_aw_addr[1];
  assign append_bus.aw_beats = cl_aw_beats[1];
  assign append_bus.w_valid = cl_w_valid[1];
  assign append_bus.w_data = cl_w_data[1];
  assign append_bus.w_strb = cl_w_strb[1];
  assign append_bus.w_last = cl_w_last[1];
  assign cl_aw_ready[1] = append_bus.aw_ready;
  assign cl_w_ready[1] = append_bus.w_ready;
  assign cl_b_valid[1] = append_bus.b_valid;
  assign cl_b_error[1] = append_bus.b_error;

  assign copy_bus.aw_valid = cl_aw_valid[2];
  assign copy_bus.aw_addr = cl_aw_addr[2];
  assign copy_bus.aw_beats = cl_aw_beats[2];
  assign copy_bus.w_valid = cl_w_valid[2];
  assign copy_bus.w_data = cl_w_data[2];
  assign copy_bus.w_strb = cl_w_strb[2];
  assign copy_bus.w_last = cl_w_last[2];
  assign copy_bus.aw_cancel = copy_aw_cancel;
  assign copy_aw_drop = copy_bus.aw_drop;
  assign cl_aw_ready[2] = copy_bus.aw_ready;
  assign cl_w_ready[2] = copy_bus.w_ready;
  assign cl_b_valid[2] = copy_bus.b_valid;
  assign cl_b_error[2] = copy_bus.b_error;

  // AXI write port
  assign awid = axi_bus.awid;
  assign awaddr = axi_bus.awaddr;
  assign awlen = axi_bus.awlen;
  assign awsize = axi_bus.awsize;
  assign awburst = axi_bus.awburst;
  assign awlock = axi_bus.awlock;
  assign awcache = axi_bus.awcache;
  assign awprot = axi_bus.awprot;
  assign awvalid = axi_bus.awvalid;
  assign axi_bus.awready = awready;
  assign wdata = axi_bus.wdata;
  assign wstrb = axi_bus.wstrb;
  assign wlast = axi_bus.wlast;
  assign wvalid = axi_bus.wvalid;
  assign axi_bus.wready = wready;
  assign axi_bus.bid = bid;
  assign axi_bus.bresp = bresp;
  assign axi_bus.bvalid = bvalid;
  assign bready = axi_bus.bready;

  // Show the drops of the design's own output client
  assign output_aw_drop = u_dut.output_wr.aw_drop;

  assign ev_valid = ev_bus.valid;
  assign ev_job = ev_bus.job;
  assign ev_kind = ev_bus.kind;
  assign ev_status = ev_bus.status;
  assign ev_data = ev_bus.data;
  assign write_beat = stat_bus.write_beat;
  assign write_idle = stat_bus.write_idle;

  // Hold the design in reset until the test drives rst_n low, because a random initial clock
  // level can look like an edge before the first reset.
  logic reset_seen = 1'b0;
  logic dut_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign dut_rst_n = rst_n && reset_seen;

  sk_finalize #(
      .LANES       (LANES),
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_dut (
      .clk      (clk),
      .rst_n    (dut_rst_n),
      .ctx      (ctx_bus.finalize),
      .done     (done_bus.sink),
      .o        (o_bus.reader),
      .ml       (ml_bus.reader),
      .wr_record(record_bus.server),
      .wr_append(append_bus.server),
      .wr_copy  (copy_bus.cancel_server),
      .axi_w    (axi_bus.master),
      .ev       (ev_bus.source),
      .stat     (stat_bus.finalize)
  );

endmodule
