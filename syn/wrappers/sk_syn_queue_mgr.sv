// Queue manager synthesis wrapper

module sk_syn_queue_mgr
  import sk_pkg::*;
#(
    parameter int MAX_HEAD_DIM = 256
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic cfg_enable,
    input logic [ADDR_W-1:0] cfg_kv_base,
    input logic [5:0] cfg_frame_shift,
    input sk_ring_cfg_t cfg_ring[QUEUES],
    input logic [QUEUES-1:0] cfg_drain_request,
    input logic [QUEUES-1:0] cfg_abort_request,
    input sk_cring_cfg_t cfg_cring,
    input sk_slot_t cfg_slot[SLOTS],
    input logic [GEN_W-1:0] cfg_slot_gen[SLOTS],

    // Status and counters
    output logic [RING_INDEX_W-1:0] stat_ring_head[QUEUES],
    output logic [QUEUES-1:0] stat_ring_drained,
    output logic [QUEUES-1:0] stat_ring_draining,
    output logic [QUEUES-1:0] stat_ring_aborting,
    output logic [RING_INDEX_W-1:0] stat_cring_tail,
    output logic stat_record_written,
    output logic stat_job_failed,
    output logic [TAG_W-1:0] stat_fail_tag,
    output logic [RING_INDEX_W-1:0] stat_fail_index,
    output sk_status_e stat_fail_status,
    output logic [QUEUE_W-1:0] stat_fail_queue,
    output sk_status_e stat_lost_status,
    output logic stat_record_lost,
    output logic [RING_INDEX_W-1:0] stat_lost_slot,
    output logic stat_idle,

    // Descriptor reads
    output logic desc_rd_req_valid,
    output logic [ADDR_W-1:0] desc_rd_req_addr,
    output logic [BEATS_W-1:0] desc_rd_req_beats,
    output logic [CTX_W-1:0] desc_rd_req_ctx,
    output logic [CONTEXTS-1:0] desc_rd_req_cancel,
    input logic desc_rd_req_ready,
    input logic desc_rd_rsp_valid,
    output logic desc_rd_rsp_ready,
    input logic [DATA_W-1:0] desc_rd_rsp_data,
    input logic desc_rd_rsp_last,
    input logic desc_rd_rsp_error,
    input logic desc_rd_rsp_drop,

    // Dispatch
    output logic dispatch_valid,
    output logic [CTX_W-1:0] dispatch_ctx,
    output sk_job_t dispatch_job,
    input logic dispatch_ready,
    input logic [CONTEXTS-1:0] dispatch_free,
    output logic [CONTEXTS-1:0] dispatch_kill,

    // Copy and compress commands
    output logic cmd_valid,
    output logic [JOB_W-1:0] cmd_job,
    output logic cmd_compress,
    output logic [PAGE_W-1:0] cmd_src_page,
    output logic [PAGE_W-1:0] cmd_dst_page,
    output logic [LINES_W-1:0] cmd_k_lines,
    output logic [LINES_W-1:0] cmd_v_lines,
    output sk_head_dim_e cmd_head_dim,
    output sk_page_e cmd_page,
    input logic cmd_ready,

    // Invalidation
    output logic inval_req_valid,
    output logic inval_req_all,
    output logic [SEQ_W-1:0] inval_req_seq,
    output logic [JOB_W-1:0] inval_req_job,
    input logic inval_req_ready,
    input logic inval_done_valid,
    input logic [JOB_W-1:0] inval_done_job,

    // Fetch events
    input logic ev_fetch_valid,
    input logic [JOB_W-1:0] ev_fetch_job,
    input sk_event_e ev_fetch_kind,
    input sk_status_e ev_fetch_status,
    input logic [63:0] ev_fetch_data,

    // K decoder events
    input logic ev_decoder0_valid,
    input logic [JOB_W-1:0] ev_decoder0_job,
    input sk_event_e ev_decoder0_kind,
    input sk_status_e ev_decoder0_status,
    input logic [63:0] ev_decoder0_data,

    // V decoder events
    input logic ev_decoder1_valid,
    input logic [JOB_W-1:0] ev_decoder1_job,
    input sk_event_e ev_decoder1_kind,
    input sk_status_e ev_decoder1_status,
    input logic [63:0] ev_decoder1_data,

    // Append events
    input logic ev_append_valid,
    input logic [JOB_W-1:0] ev_append_job,
    input sk_event_e ev_append_kind,
    input sk_status_e ev_append_status,
    input logic [63:0] ev_append_data,

    // Finalize events
    input logic ev_finalize_valid,
    input logic [JOB_W-1:0] ev_finalize_job,
    input sk_event_e ev_finalize_kind,
    input sk_status_e ev_finalize_status,
    input logic [63:0] ev_finalize_data,

    // Store events
    input logic ev_store_valid,
    input logic [JOB_W-1:0] ev_store_job,
    input sk_event_e ev_store_kind,
    input sk_status_e ev_store_status,
    input logic [63:0] ev_store_data,

    // Completion record writes
    output logic record_wr_aw_valid,
    output logic [ADDR_W-1:0] record_wr_aw_addr,
    output logic [BEATS_W-1:0] record_wr_aw_beats,
    input logic record_wr_aw_ready,
    output logic record_wr_w_valid,
    output logic [DATA_W-1:0] record_wr_w_data,
    output logic [STRB_W-1:0] record_wr_w_strb,
    output logic record_wr_w_last,
    input logic record_wr_w_ready,
    input logic record_wr_b_valid,
    input logic record_wr_b_error
);

  // Unit interfaces
  sk_cfg_if cfg_if ();
  sk_stat_if stat_if ();
  sk_rd_if desc_rd_if ();
  sk_dispatch_if dispatch_if ();
  sk_cmd_if cmd_if ();
  sk_inval_if inval_if ();
  sk_event_if ev_fetch_if ();
  sk_event_if ev_decoder0_if ();
  sk_event_if ev_decoder1_if ();
  sk_event_if ev_append_if ();
  sk_event_if ev_finalize_if ();
  sk_event_if ev_store_if ();
  sk_wr_if record_wr_if ();

  // Connect configuration
  assign cfg_if.enable = cfg_enable;
  assign cfg_if.kv_base = cfg_kv_base;
  assign cfg_if.frame_shift = cfg_frame_shift;
  assign cfg_if.ring = cfg_ring;
  assign cfg_if.drain_request = cfg_drain_request;
  assign cfg_if.abort_request = cfg_abort_request;
  assign cfg_if.cring = cfg_cring;
  assign cfg_if.slot = cfg_slot;
  assign cfg_if.slot_gen = cfg_slot_gen;

  // Connect status and counters
  assign stat_ring_head = stat_if.ring_head;
  assign stat_ring_drained = stat_if.ring_drained;
  assign stat_ring_draining = stat_if.ring_draining;
  assign stat_ring_aborting = stat_if.ring_aborting;
  assign stat_cring_tail = stat_if.cring_tail;
  assign stat_record_written = stat_if.record_written;
  assign stat_job_failed = stat_if.job_failed;
  assign stat_fail_tag = stat_if.fail_tag;
  assign stat_fail_index = stat_if.fail_index;
  assign stat_fail_status = stat_if.fail_status;
  assign stat_fail_queue = stat_if.fail_queue;
  assign stat_lost_status = stat_if.lost_status;
  assign stat_record_lost = stat_if.record_lost;
  assign stat_lost_slot = stat_if.lost_slot;
  assign stat_idle = stat_if.idle;

  // Connect descriptor reads
  assign desc_rd_req_valid = desc_rd_if.req_valid;
  assign desc_rd_req_addr = desc_rd_if.req_addr;
  assign desc_rd_req_beats = desc_rd_if.req_beats;
  assign desc_rd_req_ctx = desc_rd_if.req_ctx;
  assign desc_rd_req_cancel = desc_rd_if.req_cancel;
  assign desc_rd_if.req_ready = desc_rd_req_ready;
  assign desc_rd_if.rsp_valid = desc_rd_rsp_valid;
  assign desc_rd_rsp_ready = desc_rd_if.rsp_ready;
  assign desc_rd_if.rsp_data = desc_rd_rsp_data;
  assign desc_rd_if.rsp_last = desc_rd_rsp_last;
  assign desc_rd_if.rsp_error = desc_rd_rsp_error;
  assign desc_rd_if.rsp_drop = desc_rd_rsp_drop;

  // Connect dispatch
  assign dispatch_valid = dispatch_if.valid;
  assign dispatch_ctx = dispatch_if.ctx;
  assign dispatch_job = dispatch_if.job;
  assign dispatch_if.ready = dispatch_ready;
  assign dispatch_if.free = dispatch_free;
  assign dispatch_kill = dispatch_if.kill;

  // Connect copy and compress commands
  assign cmd_valid = cmd_if.valid;
  assign cmd_job = cmd_if.job;
  assign cmd_compress = cmd_if.compress;
  assign cmd_src_page = cmd_if.src_page;
  assign cmd_dst_page = cmd_if.dst_page;
  assign cmd_k_lines = cmd_if.k_lines;
  assign cmd_v_lines = cmd_if.v_lines;
  assign cmd_head_dim = cmd_if.head_dim;
  assign cmd_page = cmd_if.page;
  assign cmd_if.ready = cmd_ready;

  // Connect invalidation
  assign inval_req_valid = inval_if.req_valid;
  assign inval_req_all = inval_if.req_all;
  assign inval_req_seq = inval_if.req_seq;
  assign inval_req_job = inval_if.req_job;
  assign inval_if.req_ready = inval_req_ready;
  assign inval_if.done_valid = inval_done_valid;
  assign inval_if.done_job = inval_done_job;

  // Connect fetch events
  assign ev_fetch_if.valid = ev_fetch_valid;
  assign ev_fetch_if.job = ev_fetch_job;
  assign ev_fetch_if.kind = ev_fetch_kind;
  assign ev_fetch_if.status = ev_fetch_status;
  assign ev_fetch_if.data = ev_fetch_data;

  // Connect K decoder events
  assign ev_decoder0_if.valid = ev_decoder0_valid;
  assign ev_decoder0_if.job = ev_decoder0_job;
  assign ev_decoder0_if.kind = ev_decoder0_kind;
  assign ev_decoder0_if.status = ev_decoder0_status;
  assign ev_decoder0_if.data = ev_decoder0_data;

  // Connect V decoder events
  assign ev_decoder1_if.valid = ev_decoder1_valid;
  assign ev_decoder1_if.job = ev_decoder1_job;
  assign ev_decoder1_if.kind = ev_decoder1_kind;
  assign ev_decoder1_if.status = ev_decoder1_status;
  assign ev_decoder1_if.data = ev_decoder1_data;

  // Connect append events
  assign ev_append_if.valid = ev_append_valid;
  assign ev_append_if.job = ev_append_job;
  assign ev_append_if.kind = ev_append_kind;
  assign ev_append_if.status = ev_append_status;
  assign ev_append_if.data = ev_append_data;

  // Connect finalize events
  assign ev_finalize_if.valid = ev_finalize_valid;
  assign ev_finalize_if.job = ev_finalize_job;
  assign ev_finalize_if.kind = ev_finalize_kind;
  assign ev_finalize_if.status = ev_finalize_status;
  assign ev_finalize_if.data = ev_finalize_data;

  // Connect store events
  assign ev_store_if.valid = ev_store_valid;
  assign ev_store_if.job = ev_store_job;
  assign ev_store_if.kind = ev_store_kind;
  assign ev_store_if.status = ev_store_status;
  assign ev_store_if.data = ev_store_data;

  // Connect completion record writes
  assign record_wr_aw_valid = record_wr_if.aw_valid;
  assign record_wr_aw_addr = record_wr_if.aw_addr;
  assign record_wr_aw_beats = record_wr_if.aw_beats;
  assign record_wr_if.aw_ready = record_wr_aw_ready;
  assign record_wr_w_valid = record_wr_if.w_valid;
  assign record_wr_w_data = record_wr_if.w_data;
  assign record_wr_w_strb = record_wr_if.w_strb;
  assign record_wr_w_last = record_wr_if.w_last;
  assign record_wr_if.w_ready = record_wr_w_ready;
  assign record_wr_if.b_valid = record_wr_b_valid;
  assign record_wr_if.b_error = record_wr_b_error;

  // Instantiate the unit
  sk_queue_mgr #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_queue_mgr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_if.core),
      .stat(stat_if.queue),
      .desc_rd(desc_rd_if.client),
      .dispatch(dispatch_if.source),
      .cmd(cmd_if.source),
      .inval(inval_if.source),
      .ev_fetch(ev_fetch_if.sink),
      .ev_decoder0(ev_decoder0_if.sink),
      .ev_decoder1(ev_decoder1_if.sink),
      .ev_append(ev_append_if.sink),
      .ev_finalize(ev_finalize_if.sink),
      .ev_store(ev_store_if.sink),
      .record_wr(record_wr_if.client)
  );

endmodule
