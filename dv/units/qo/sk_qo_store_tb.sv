// Query and accumulator store test harness

module sk_qo_store_tb
  import sk_pkg::*;
#(
    parameter int LANES = 512,
    parameter int MAX_HEAD_DIM = 256,
    localparam int RowsPar = LANES / 64,
    localparam int WordWidth = RowsPar * 2 * FP32_W,
    localparam int AddressWidth = $clog2(MAX_ROWS / RowsPar * MAX_HEAD_DIM / 2)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    dispatch_valid,
    output logic                    dispatch_ready,
    input  logic [       CTX_W-1:0] dispatch_ctx,
    input  logic [       JOB_W-1:0] dispatch_job,
    input  logic [      ROWS_W-1:0] dispatch_rows,
    input  logic [             1:0] dispatch_head_dim,
    input  logic [      ADDR_W-1:0] dispatch_q_addr,
    output logic [    CONTEXTS-1:0] free,
    input  logic [    CONTEXTS-1:0] kill,
    input  logic [        JOBS-1:0] job_kill,
    output logic [    CONTEXTS-1:0] ctx_valid,
    output logic [    CONTEXTS-1:0] ctx_q_ready,
    output logic [    CONTEXTS-1:0] ctx_kill,
    input  logic                    release_valid,
    input  logic [       CTX_W-1:0] release_ctx,
    input  logic [    CONTEXTS-1:0] append_busy,
    output logic                    req_valid,
    input  logic                    req_ready,
    output logic [      ADDR_W-1:0] req_addr,
    output logic [     BEATS_W-1:0] req_beats,
    output logic [       CTX_W-1:0] req_ctx,
    output logic [    CONTEXTS-1:0] req_cancel,
    input  logic                    rsp_valid,
    output logic                    rsp_ready,
    input  logic [      DATA_W-1:0] rsp_data,
    input  logic                    rsp_last,
    input  logic                    rsp_error,
    input  logic                    rsp_drop,
    input  logic                    q_rd_enable,
    input  logic [       CTX_W-1:0] q_rd_ctx,
    input  logic [       ROW_W-1:0] q_rd_row,
    input  logic [     SLICE_W-1:0] q_rd_slice,
    output logic [      DATA_W-1:0] q_rd_data,
    input  logic                    ml_rd_enable,
    input  logic [       CTX_W-1:0] ml_rd_ctx,
    input  logic [       ROW_W-1:0] ml_rd_row,
    output logic [      FP32_W-1:0] ml_rd_m,
    output logic [      FP32_W-1:0] ml_rd_l,
    output logic                    ml_rd_contributed,
    input  logic                    ml_wr_enable,
    input  logic [       CTX_W-1:0] ml_wr_ctx,
    input  logic [       ROW_W-1:0] ml_wr_row,
    input  logic [      FP32_W-1:0] ml_wr_m,
    input  logic [      FP32_W-1:0] ml_wr_l,
    input  logic                    ml_wr_contributed,
    input  logic                    mlf_rd_enable,
    input  logic [       CTX_W-1:0] mlf_rd_ctx,
    input  logic [       ROW_W-1:0] mlf_rd_row,
    output logic [      FP32_W-1:0] mlf_rd_m,
    output logic [      FP32_W-1:0] mlf_rd_l,
    output logic                    mlf_rd_contributed,
    input  logic                    o_rd_enable,
    input  logic [       CTX_W-1:0] o_rd_ctx,
    input  logic [AddressWidth-1:0] o_rd_addr,
    output logic [   WordWidth-1:0] o_rd_data,
    input  logic                    o_wr_enable,
    input  logic [       CTX_W-1:0] o_wr_ctx,
    input  logic [AddressWidth-1:0] o_wr_addr,
    input  logic [   WordWidth-1:0] o_wr_data,
    input  logic                    of_rd_enable,
    input  logic [       CTX_W-1:0] of_rd_ctx,
    input  logic [AddressWidth-1:0] of_rd_addr,
    output logic [   WordWidth-1:0] of_rd_data,
    output logic                    ev_valid,
    output logic [       JOB_W-1:0] ev_job,
    output logic [             7:0] ev_status,
    output logic [            63:0] ev_data
);

  sk_dispatch_if dispatch_bus ();
  sk_ctx_if ctx_bus ();
  sk_rd_if q_rd_bus ();
  sk_qrd_if q_bus ();
  sk_ml_if ml_bus ();
  sk_ml_if ml_final_bus ();
  sk_orw_if #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .ROWS_PAR(RowsPar)
  ) o_bus ();
  sk_orw_if #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .ROWS_PAR(RowsPar)
  ) o_final_bus ();
  sk_event_if ev_bus ();

  // Dispatch
  always_comb begin
    dispatch_bus.job = '0;
    dispatch_bus.job.job = dispatch_job;
    dispatch_bus.job.rows = dispatch_rows;
    dispatch_bus.job.head_dim = sk_head_dim_e'(dispatch_head_dim);
    dispatch_bus.job.q_addr = dispatch_q_addr;
  end

  assign dispatch_bus.valid = dispatch_valid;
  assign dispatch_bus.ctx = dispatch_ctx;
  assign dispatch_bus.kill = kill;
  assign dispatch_bus.job_kill = job_kill;
  assign dispatch_ready = dispatch_bus.ready;
  assign free = dispatch_bus.free;

  // Context state
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    assign ctx_valid[c] = ctx_bus.ctx[c].valid;
    assign ctx_q_ready[c] = ctx_bus.ctx[c].q_ready;
    assign ctx_kill[c] = ctx_bus.ctx[c].kill;
  end

  assign ctx_bus.release_valid = release_valid;
  assign ctx_bus.release_ctx = release_ctx;
  assign ctx_bus.append_busy = append_busy;

  // Query read client
  assign req_valid = q_rd_bus.req_valid;
  assign req_addr = q_rd_bus.req_addr;
  assign req_beats = q_rd_bus.req_beats;
  assign req_ctx = q_rd_bus.req_ctx;
  assign req_cancel = q_rd_bus.req_cancel;
  assign q_rd_bus.req_ready = req_ready;
  assign q_rd_bus.rsp_valid = rsp_valid;
  assign q_rd_bus.rsp_data = rsp_data;
  assign q_rd_bus.rsp_last = rsp_last;
  assign q_rd_bus.rsp_error = rsp_error;
  assign q_rd_bus.rsp_drop = rsp_drop;
  assign rsp_ready = q_rd_bus.rsp_ready;

  // Query read port
  assign q_bus.rd_enable = q_rd_enable;
  assign q_bus.rd_ctx = q_rd_ctx;
  assign q_bus.rd_row = q_rd_row;
  assign q_bus.rd_slice = q_rd_slice;
  assign q_rd_data = q_bus.rd_data;

  // Running max and sum ports
  assign ml_bus.rd_enable = ml_rd_enable;
  assign ml_bus.rd_ctx = ml_rd_ctx;
  assign ml_bus.rd_row = ml_rd_row;
  assign ml_bus.wr_enable = ml_wr_enable;
  assign ml_bus.wr_ctx = ml_wr_ctx;
  assign ml_bus.wr_row = ml_wr_row;
  assign ml_bus.wr_m = ml_wr_m;
  assign ml_bus.wr_l = ml_wr_l;
  assign ml_bus.wr_contributed = ml_wr_contributed;
  assign ml_rd_m = ml_bus.rd_m;
  assign ml_rd_l = ml_bus.rd_l;
  assign ml_rd_contributed = ml_bus.rd_contributed;

  assign ml_final_bus.rd_enable = mlf_rd_enable;
  assign ml_final_bus.rd_ctx = mlf_rd_ctx;
  assign ml_final_bus.rd_row = mlf_rd_row;
  assign ml_final_bus.wr_enable = 1'b0;
  assign ml_final_bus.wr_ctx = '0;
  assign ml_final_bus.wr_row = '0;
  assign ml_final_bus.wr_m = '0;
  assign ml_final_bus.wr_l = '0;
  assign ml_final_bus.wr_contributed = 1'b0;
  assign mlf_rd_m = ml_final_bus.rd_m;
  assign mlf_rd_l = ml_final_bus.rd_l;
  assign mlf_rd_contributed = ml_final_bus.rd_contributed;

  // Accumulator ports
  assign o_bus.rd_enable = o_rd_enable;
  assign o_bus.rd_ctx = o_rd_ctx;
  assign o_bus.rd_addr = o_rd_addr;
  assign o_bus.wr_enable = o_wr_enable;
  assign o_bus.wr_ctx = o_wr_ctx;
  assign o_bus.wr_addr = o_wr_addr;
  assign o_bus.wr_data = o_wr_data;
  assign o_rd_data = o_bus.rd_data;

  assign o_final_bus.rd_enable = of_rd_enable;
  assign o_final_bus.rd_ctx = of_rd_ctx;
  assign o_final_bus.rd_addr = of_rd_addr;
  assign o_final_bus.wr_enable = 1'b0;
  assign o_final_bus.wr_ctx = '0;
  assign o_final_bus.wr_addr = '0;
  assign o_final_bus.wr_data = '0;
  assign of_rd_data = o_final_bus.rd_data;

  // Events
  assign ev_valid = ev_bus.valid;
  assign ev_job = ev_bus.job;
  assign ev_status = ev_bus.status;
  assign ev_data = ev_bus.data;

  // Hold the design in reset from time zero until the testbench drives rst_n low, because a
  // random initial clock level can look like an edge before the first reset.
  logic reset_seen = 1'b0;
  logic dut_rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign dut_rst_n = rst_n && reset_seen;

  sk_qo_store #(
      .LANES       (LANES),
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_dut (
      .clk     (clk),
      .rst_n   (dut_rst_n),
      .dispatch(dispatch_bus),
      .ctx     (ctx_bus),
      .q_rd    (q_rd_bus),
      .q       (q_bus),
      .ml      (ml_bus),
      .ml_final(ml_final_bus),
      .o       (o_bus),
      .o_final (o_final_bus),
      .ev      (ev_bus)
  );

endmodule
