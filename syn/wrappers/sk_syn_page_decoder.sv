// Page decoder synthesis wrapper

module sk_syn_page_decoder
  import sk_pkg::*;
#(
    parameter int MAX_HEAD_DIM = 256,
    parameter int PLANE = 0
) (
    input logic clk,
    input logic rst_n,

    // Context state
    input sk_ctx_t ctx_ctx[CONTEXTS],

    // Plane beats
    input logic beat_valid,
    input logic [DATA_W-1:0] beat_data,
    input sk_plane_t beat_plane,
    input logic beat_sop,
    input logic beat_eop,
    input logic beat_job_end,
    output logic beat_ready,

    // Forwarded rows
    output logic fwd_rd_enable,
    output logic [CTX_W-1:0] fwd_rd_ctx,
    output logic [TILE_TOKEN_W-1:0] fwd_rd_row,
    output logic [SLICE_W-1:0] fwd_rd_slice,
    input logic [DATA_W-1:0] fwd_rd_data,
    input logic [CONTEXTS-1:0] fwd_ready,

    // Elements
    output logic elem_valid,
    output logic [DATA_W-1:0] elem_data,
    output sk_elem_tag_t elem_tag,
    output logic elem_job_end,
    input logic elem_ready,

    // Events
    output logic ev_valid,
    output logic [JOB_W-1:0] ev_job,
    output sk_event_e ev_kind,
    output sk_status_e ev_status,
    output logic [63:0] ev_data
);

  // Unit interfaces
  sk_ctx_if ctx_if ();
  sk_beat_if beat_if ();
  sk_fwd_if fwd_if ();
  sk_elem_if elem_if ();
  sk_event_if ev_if ();

  // Connect context state
  assign ctx_if.ctx = ctx_ctx;

  // Connect plane beats
  assign beat_if.valid = beat_valid;
  assign beat_if.data = beat_data;
  assign beat_if.plane = beat_plane;
  assign beat_if.sop = beat_sop;
  assign beat_if.eop = beat_eop;
  assign beat_if.job_end = beat_job_end;
  assign beat_ready = beat_if.ready;

  // Connect forwarded rows
  assign fwd_rd_enable = fwd_if.rd_enable;
  assign fwd_rd_ctx = fwd_if.rd_ctx;
  assign fwd_rd_row = fwd_if.rd_row;
  assign fwd_rd_slice = fwd_if.rd_slice;
  assign fwd_if.rd_data = fwd_rd_data;
  assign fwd_if.ready = fwd_ready;

  // Connect elements
  assign elem_valid = elem_if.valid;
  assign elem_data = elem_if.data;
  assign elem_tag = elem_if.tag;
  assign elem_job_end = elem_if.job_end;
  assign elem_if.ready = elem_ready;

  // Connect events
  assign ev_valid = ev_if.valid;
  assign ev_job = ev_if.job;
  assign ev_kind = ev_if.kind;
  assign ev_status = ev_if.status;
  assign ev_data = ev_if.data;

  // Instantiate the unit
  sk_page_decoder #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .PLANE(PLANE)
  ) u_page_decoder (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_if.user),
      .beat(beat_if.sink),
      .fwd(fwd_if.reader),
      .elem(elem_if.source),
      .ev(ev_if.source)
  );

endmodule
