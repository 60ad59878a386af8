// Query and accumulator store synthesis wrapper

module sk_syn_qo_store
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

    // Dispatch
    input logic dispatch_valid,
    input logic [CTX_W-1:0] dispatch_ctx,
    input sk_job_t dispatch_job,
    output logic dispatch_ready,
    output logic [CONTEXTS-1:0] dispatch_free,
    input logic [CONTEXTS-1:0] dispatch_kill,

    // Context state
    output sk_ctx_t ctx_ctx[CONTEXTS],
    input logic ctx_release_valid,
    input logic [CTX_W-1:0] ctx_release_ctx,
    input logic [CONTEXTS-1:0] ctx_append_busy,

    // Q reads
    output logic q_rd_req_valid,
    output logic [ADDR_W-1:0] q_rd_req_addr,
    output logic [BEATS_W-1:0] q_rd_req_beats,
    output logic [CTX_W-1:0] q_rd_req_ctx,
    output logic [CONTEXTS-1:0] q_rd_req_cancel,
    input logic q_rd_req_ready,
    input logic q_rd_rsp_valid,
    output logic q_rd_rsp_ready,
    input logic [DATA_W-1:0] q_rd_rsp_data,
    input logic q_rd_rsp_last,
    input logic q_rd_rsp_error,
    input logic q_rd_rsp_drop,

    // Q port
    input logic q_rd_enable,
    input logic [CTX_W-1:0] q_rd_ctx,
    input logic [ROW_W-1:0] q_rd_row,
    input logic [SLICE_W-1:0] q_rd_slice,
    output logic [DATA_W-1:0] q_rd_data,

    // Running max and sum
    input logic ml_rd_enable,
    input logic [CTX_W-1:0] ml_rd_ctx,
    input logic [ROW_W-1:0] ml_rd_row,
    output logic [FP32_W-1:0] ml_rd_m,
    output logic [FP32_W-1:0] ml_rd_l,
    output logic ml_rd_contributed,
    input logic ml_wr_enable,
    input logic [CTX_W-1:0] ml_wr_ctx,
    input logic [ROW_W-1:0] ml_wr_row,
    input logic [FP32_W-1:0] ml_wr_m,
    input logic [FP32_W-1:0] ml_wr_l,
    input logic ml_wr_contributed,

    // Max and sum for finalize
    input logic ml_final_rd_enable,
    input logic [CTX_W-1:0] ml_final_rd_ctx,
    input logic [ROW_W-1:0] ml_final_rd_row,
    output logic [FP32_W-1:0] ml_final_rd_m,
    output logic [FP32_W-1:0] ml_final_rd_l,
    output logic ml_final_rd_contributed,
    input logic ml_final_wr_enable,
    input logic [CTX_W-1:0] ml_final_wr_ctx,
    input logic [ROW_W-1:0] ml_final_wr_row,
    input logic [FP32_W-1:0] ml_final_wr_m,
    input logic [FP32_W-1:0] ml_final_wr_l,
    input logic ml_final_wr_contributed,

    // Accumulator port
    input logic o_rd_enable,
    input logic [CTX_W-1:0] o_rd_ctx,
    input logic [OAddressWidth-1:0] o_rd_addr,
    output logic [OWordWidth-1:0] o_rd_data,
    input logic o_wr_enable,
    input logic [CTX_W-1:0] o_wr_ctx,
    input logic [OAddressWidth-1:0] o_wr_addr,
    input logic [OWordWidth-1:0] o_wr_data,

    // Accumulator port for finalize
    input logic o_final_rd_enable,
    input logic [CTX_W-1:0] o_final_rd_ctx,
    input logic [OAddressWidth-1:0] o_final_rd_addr,
    output logic [OWordWidth-1:0] o_final_rd_data,
    input logic o_final_wr_enable,
    input logic [CTX_W-1:0] o_final_wr_ctx,
    input logic [OAddressWidth-1:0] o_final_wr_addr,
    input logic [OWordWidth-1:0] o_final_wr_data,

    // Events
    output logic ev_valid,
    output logic [JOB_W-1:0] ev_job,
    output sk_event_e ev_kind,
    output sk_status_e ev_status,
    output logic [63:0] ev_data
);

  // Unit interfaces
  sk_dispatch_if dispatch_if ();
  sk_ctx_if ctx_if ();
  sk_rd_if q_rd_if ();
  sk_qrd_if q_if ();
  sk_ml_if ml_if ();
  sk_ml_if ml_final_if ();
  sk_orw_if #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .ROWS_PAR(RowsPar)
  ) o_if ();
  sk_orw_if #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .ROWS_PAR(RowsPar)
  ) o_final_if ();
  sk_event_if ev_if ();

  // Connect dispatch
  assign dispatch_if.valid = dispatch_valid;
  assign dispatch_if.ctx = dispatch_ctx;
  assign dispatch_if.job = dispatch_job;
  assign dispatch_ready = dispatch_if.ready;
  assign dispatch_free = dispatch_if.free;
  assign dispatch_if.kill = dispatch_kill;

  // Connect context state
  assign ctx_ctx = ctx_if.ctx;
  assign ctx_if.release_valid = ctx_release_valid;
  assign ctx_if.release_ctx = ctx_release_ctx;
  assign ctx_if.append_busy = ctx_append_busy;

  // Connect Q reads
  assign q_rd_req_valid = q_rd_if.req_valid;
  assign q_rd_req_addr = q_rd_if.req_addr;
  assign q_rd_req_beats = q_rd_if.req_beats;
  assign q_rd_req_ctx = q_rd_if.req_ctx;
  assign q_rd_req_cancel = q_rd_if.req_cancel;
  assign q_rd_if.req_ready = q_rd_req_ready;
  assign q_rd_if.rsp_valid = q_rd_rsp_valid;
  assign q_rd_rsp_ready = q_rd_if.rsp_ready;
  assign q_rd_if.rsp_data = q_rd_rsp_data;
  assign q_rd_if.rsp_last = q_rd_rsp_last;
  assign q_rd_if.rsp_error = q_rd_rsp_error;
  assign q_rd_if.rsp_drop = q_rd_rsp_drop;

  // Connect Q port
  assign q_if.rd_enable = q_rd_enable;
  assign q_if.rd_ctx = q_rd_ctx;
  assign q_if.rd_row = q_rd_row;
  assign q_if.rd_slice = q_rd_slice;
  assign q_rd_data = q_if.rd_data;

  // Connect running max and sum
  assign ml_if.rd_enable = ml_rd_enable;
  assign ml_if.rd_ctx = ml_rd_ctx;
  assign ml_if.rd_row = ml_rd_row;
  assign ml_rd_m = ml_if.rd_m;
  assign ml_rd_l = ml_if.rd_l;
  assign ml_rd_contributed = ml_if.rd_contributed;
  assign ml_if.wr_enable = ml_wr_enable;
  assign ml_if.wr_ctx = ml_wr_ctx;
  assign ml_if.wr_row = ml_wr_row;
  assign ml_if.wr_m = ml_wr_m;
  assign ml_if.wr_l = ml_wr_l;
  assign ml_if.wr_contributed = ml_wr_contributed;

  // Connect max and sum for finalize
  assign ml_final_if.rd_enable = ml_final_rd_enable;
  assign ml_final_if.rd_ctx = ml_final_rd_ctx;
  assign ml_final_if.rd_row = ml_final_rd_row;
  assign ml_final_rd_m = ml_final_if.rd_m;
  assign ml_final_rd_l = ml_final_if.rd_l;
  assign ml_final_rd_contributed = ml_final_if.rd_contributed;
  assign ml_final_if.wr_enable = ml_final_wr_enable;
  assign ml_final_if.wr_ctx = ml_final_wr_ctx;
  assign ml_final_if.wr_row = ml_final_wr_row;
  assign ml_final_if.wr_m = ml_final_wr_m;
  assign ml_final_if.wr_l = ml_final_wr_l;
  assign ml_final_if.wr_contributed = ml_final_wr_contributed;

  // Connect accumulator port
  assign o_if.rd_enable = o_rd_enable;
  assign o_if.rd_ctx = o_rd_ctx;
  assign o_if.rd_addr = o_rd_addr;
  assign o_rd_data = o_if.rd_data;
  assign o_if.wr_enable = o_wr_enable;
  assign o_if.wr_ctx = o_wr_ctx;
  assign o_if.wr_addr = o_wr_addr;
  assign o_if.wr_data = o_wr_data;

  // Connect accumulator port for finalize
  assign o_final_if.rd_enable = o_final_rd_enable;
  assign o_final_if.rd_ctx = o_final_rd_ctx;
  assign o_final_if.rd_addr = o_final_rd_addr;
  assign o_final_rd_data = o_final_if.rd_data;
  assign o_final_if.wr_enable = o_final_wr_enable;
  assign o_final_if.wr_ctx = o_final_wr_ctx;
  assign o_final_if.wr_addr = o_final_wr_addr;
  assign o_final_if.wr_data = o_final_wr_data;

  // Connect events
  assign ev_valid = ev_if.valid;
  assign ev_job = ev_if.job;
  assign ev_kind = ev_if.kind;
  assign ev_status = ev_if.status;
  assign ev_data = ev_if.data;

  // Instantiate the unit
  sk_qo_store #(
      .LANES(LANES),
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_qo_store (
      .clk(clk),
      .rst_n(rst_n),
      .dispatch(dispatch_if.sink),
      .ctx(ctx_if.store),
      .q_rd(q_rd_if.client),
      .q(q_if.store),
      .ml(ml_if.store),
      .ml_final(ml_final_if.store),
      .o(o_if.store),
      .o_final(o_final_if.store),
      .ev(ev_if.source)
  );

endmodule
