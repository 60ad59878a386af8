// Append and copy synthesis wrapper

module sk_syn_append_copy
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

    // Context state
    input sk_ctx_t ctx_ctx[CONTEXTS],
    output logic [CONTEXTS-1:0] ctx_append_busy,

    // Copy and compress commands
    input logic cmd_valid,
    input logic [JOB_W-1:0] cmd_job,
    input logic cmd_compress,
    input logic [PAGE_W-1:0] cmd_src_page,
    input logic [PAGE_W-1:0] cmd_dst_page,
    input logic [LINES_W-1:0] cmd_k_lines,
    input logic [LINES_W-1:0] cmd_v_lines,
    input sk_head_dim_e cmd_head_dim,
    input sk_page_e cmd_page,
    output logic cmd_ready,

    // New-row reads
    output logic new_rd_req_valid,
    output logic [ADDR_W-1:0] new_rd_req_addr,
    output logic [BEATS_W-1:0] new_rd_req_beats,
    output logic [CTX_W-1:0] new_rd_req_ctx,
    output logic [CONTEXTS-1:0] new_rd_req_cancel,
    input logic new_rd_req_ready,
    input logic new_rd_rsp_valid,
    output logic new_rd_rsp_ready,
    input logic [DATA_W-1:0] new_rd_rsp_data,
    input logic new_rd_rsp_last,
    input logic new_rd_rsp_error,
    input logic new_rd_rsp_drop,

    // Copy reads
    output logic copy_rd_req_valid,
    output logic [ADDR_W-1:0] copy_rd_req_addr,
    output logic [BEATS_W-1:0] copy_rd_req_beats,
    output logic [CTX_W-1:0] copy_rd_req_ctx,
    output logic [CONTEXTS-1:0] copy_rd_req_cancel,
    input logic copy_rd_req_ready,
    input logic copy_rd_rsp_valid,
    output logic copy_rd_rsp_ready,
    input logic [DATA_W-1:0] copy_rd_rsp_data,
    input logic copy_rd_rsp_last,
    input logic copy_rd_rsp_error,
    input logic copy_rd_rsp_drop,

    // Translations
    output logic xlat_req_valid,
    output logic [SEQ_W-1:0] xlat_req_seq,
    output logic [LAYER_W-1:0] xlat_req_layer,
    output logic [HEAD_W-1:0] xlat_req_kv_head,
    output logic [BLOCK_W-1:0] xlat_req_block,
    output logic [ADDR_W-1:0] xlat_req_bt_addr,
    input logic xlat_req_ready,
    input logic xlat_rsp_valid,
    input sk_bte_t xlat_rsp_entry,
    input logic [EPOCH_W-1:0] xlat_rsp_epoch,
    input logic xlat_rsp_invalid,
    input logic xlat_rsp_bus_error,
    output logic xlat_release_valid,
    output logic [EPOCH_W-1:0] xlat_release_epoch,
    input logic [EPOCH_W-1:0] xlat_epoch,

    // Append writes
    output logic wr_append_aw_valid,
    output logic [ADDR_W-1:0] wr_append_aw_addr,
    output logic [BEATS_W-1:0] wr_append_aw_beats,
    input logic wr_append_aw_ready,
    output logic wr_append_w_valid,
    output logic [DATA_W-1:0] wr_append_w_data,
    output logic [STRB_W-1:0] wr_append_w_strb,
    output logic wr_append_w_last,
    input logic wr_append_w_ready,
    input logic wr_append_b_valid,
    input logic wr_append_b_error,

    // Copy writes
    output logic wr_copy_aw_valid,
    output logic [ADDR_W-1:0] wr_copy_aw_addr,
    output logic [BEATS_W-1:0] wr_copy_aw_beats,
    input logic wr_copy_aw_ready,
    output logic wr_copy_w_valid,
    output logic [DATA_W-1:0] wr_copy_w_data,
    output logic [STRB_W-1:0] wr_copy_w_strb,
    output logic wr_copy_w_last,
    input logic wr_copy_w_ready,
    input logic wr_copy_b_valid,
    input logic wr_copy_b_error,
    output logic wr_copy_aw_cancel,
    input logic wr_copy_aw_drop,
    input logic wr_copy_aw_offer,

    // K forward buffer
    input logic fwd_k_rd_enable,
    input logic [CTX_W-1:0] fwd_k_rd_ctx,
    input logic [TILE_TOKEN_W-1:0] fwd_k_rd_row,
    input logic [SLICE_W-1:0] fwd_k_rd_slice,
    output logic [DATA_W-1:0] fwd_k_rd_data,
    output logic [CONTEXTS-1:0] fwd_k_ready,

    // V forward buffer
    input logic fwd_v_rd_enable,
    input logic [CTX_W-1:0] fwd_v_rd_ctx,
    input logic [TILE_TOKEN_W-1:0] fwd_v_rd_row,
    input logic [SLICE_W-1:0] fwd_v_rd_slice,
    output logic [DATA_W-1:0] fwd_v_rd_data,
    output logic [CONTEXTS-1:0] fwd_v_ready,

    // Events
    output logic ev_valid,
    output logic [JOB_W-1:0] ev_job,
    output sk_event_e ev_kind,
    output sk_status_e ev_status,
    output logic [63:0] ev_data
);

  // Unit interfaces
  sk_cfg_if cfg_if ();
  sk_ctx_if ctx_if ();
  sk_cmd_if cmd_if ();
  sk_rd_if new_rd_if ();
  sk_rd_if copy_rd_if ();
  sk_xlat_if xlat_if ();
  sk_wr_if wr_append_if ();
  sk_wr_if wr_copy_if ();
  sk_fwd_if fwd_k_if ();
  sk_fwd_if fwd_v_if ();
  sk_event_if ev_if ();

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

  // Connect context state
  assign ctx_if.ctx = ctx_ctx;
  assign ctx_append_busy = ctx_if.append_busy;

  // Connect copy and compress commands
  assign cmd_if.valid = cmd_valid;
  assign cmd_if.job = cmd_job;
  assign cmd_if.compress = cmd_compress;
  assign cmd_if.src_page = cmd_src_page;
  assign cmd_if.dst_page = cmd_dst_page;
  assign cmd_if.k_lines = cmd_k_lines;
  assign cmd_if.v_lines = cmd_v_lines;
  assign cmd_if.head_dim = cmd_head_dim;
  assign cmd_if.page = cmd_page;
  assign cmd_ready = cmd_if.ready;

  // Connect new-row reads
  assign new_rd_req_valid = new_rd_if.req_valid;
  assign new_rd_req_addr = new_rd_if.req_addr;
  assign new_rd_req_beats = new_rd_if.req_beats;
  assign new_rd_req_ctx = new_rd_if.req_ctx;
  assign new_rd_req_cancel = new_rd_if.req_cancel;
  assign new_rd_if.req_ready = new_rd_req_ready;
  assign new_rd_if.rsp_valid = new_rd_rsp_valid;
  assign new_rd_rsp_ready = new_rd_if.rsp_ready;
  assign new_rd_if.rsp_data = new_rd_rsp_data;
  assign new_rd_if.rsp_last = new_rd_rsp_last;
  assign new_rd_if.rsp_error = new_rd_rsp_error;
  assign new_rd_if.rsp_drop = new_rd_rsp_drop;

  // Connect copy reads
  assign copy_rd_req_valid = copy_rd_if.req_valid;
  assign copy_rd_req_addr = copy_rd_if.req_addr;
  assign copy_rd_req_beats = copy_rd_if.req_beats;
  assign copy_rd_req_ctx = copy_rd_if.req_ctx;
  assign copy_rd_req_cancel = copy_rd_if.req_cancel;
  assign copy_rd_if.req_ready = copy_rd_req_ready;
  assign copy_rd_if.rsp_valid = copy_rd_rsp_valid;
  assign copy_rd_rsp_ready = copy_rd_if.rsp_ready;
  assign copy_rd_if.rsp_data = copy_rd_rsp_data;
  assign copy_rd_if.rsp_last = copy_rd_rsp_last;
  assign copy_rd_if.rsp_error = copy_rd_rsp_error;
  assign copy_rd_if.rsp_drop = copy_rd_rsp_drop;

  // Connect translations
  assign xlat_req_valid = xlat_if.req_valid;
  assign xlat_req_seq = xlat_if.req_seq;
  assign xlat_req_layer = xlat_if.req_layer;
  assign xlat_req_kv_head = xlat_if.req_kv_head;
  assign xlat_req_block = xlat_if.req_block;
  assign xlat_req_bt_addr = xlat_if.req_bt_addr;
  assign xlat_if.req_ready = xlat_req_ready;
  assign xlat_if.rsp_valid = xlat_rsp_valid;
  assign xlat_if.rsp_entry = xlat_rsp_entry;
  assign xlat_if.rsp_epoch = xlat_rsp_epoch;
  assign xlat_if.rsp_invalid = xlat_rsp_invalid;
  assign xlat_if.rsp_bus_error = xlat_rsp_bus_error;
  assign xlat_release_valid = xlat_if.release_valid;
  assign xlat_release_epoch = xlat_if.release_epoch;
  assign xlat_if.epoch = xlat_epoch;

  // Connect append writes
  assign wr_append_aw_valid = wr_append_if.aw_valid;
  assign wr_append_aw_addr = wr_append_if.aw_addr;
  assign wr_append_aw_beats = wr_append_if.aw_beats;
  assign wr_append_if.aw_ready = wr_append_aw_ready;
  assign wr_append_w_valid = wr_append_if.w_valid;
  assign wr_append_w_data = wr_append_if.w_data;
  assign wr_append_w_strb = wr_append_if.w_strb;
  assign wr_append_w_last = wr_append_if.w_last;
  assign wr_append_if.w_ready = wr_append_w_ready;
  assign wr_append_if.b_valid = wr_append_b_valid;
  assign wr_append_if.b_error = wr_append_b_error;

  // Connect copy writes
  assign wr_copy_aw_valid = wr_copy_if.aw_valid;
  assign wr_copy_aw_addr = wr_copy_if.aw_addr;
  assign wr_copy_aw_beats = wr_copy_if.aw_beats;
  assign wr_copy_if.aw_ready = wr_copy_aw_ready;
  assign wr_copy_w_valid = wr_copy_if.w_valid;
  assign wr_copy_w_data = wr_copy_if.w_data;
  assign wr_copy_w_strb = wr_copy_if.w_strb;
  assign wr_copy_w_last = wr_copy_if.w_last;
  assign wr_copy_if.w_ready = wr_copy_w_ready;
  assign wr_copy_if.b_valid = wr_copy_b_valid;
  assign wr_copy_if.b_error = wr_copy_b_error;
  assign wr_copy_aw_cancel = wr_copy_if.aw_cancel;
  assign wr_copy_if.aw_drop = wr_copy_aw_drop;
  assign wr_copy_if.aw_offer = wr_copy_aw_offer;

  // Connect K forward buffer
  assign fwd_k_if.rd_enable = fwd_k_rd_enable;
  assign fwd_k_if.rd_ctx = fwd_k_rd_ctx;
  assign fwd_k_if.rd_row = fwd_k_rd_row;
  assign fwd_k_if.rd_slice = fwd_k_rd_slice;
  assign fwd_k_rd_data = fwd_k_if.rd_data;
  assign fwd_k_ready = fwd_k_if.ready;

  // Connect V forward buffer
  assign fwd_v_if.rd_enable = fwd_v_rd_enable;
  assign fwd_v_if.rd_ctx = fwd_v_rd_ctx;
  assign fwd_v_if.rd_row = fwd_v_rd_row;
  assign fwd_v_if.rd_slice = fwd_v_rd_slice;
  assign fwd_v_rd_data = fwd_v_if.rd_data;
  assign fwd_v_ready = fwd_v_if.ready;

  // Connect events
  assign ev_valid = ev_if.valid;
  assign ev_job = ev_if.job;
  assign ev_kind = ev_if.kind;
  assign ev_status = ev_if.status;
  assign ev_data = ev_if.data;

  // Instantiate the unit
  sk_append_copy #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_append_copy (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_if.core),
      .ctx(ctx_if.append),
      .cmd(cmd_if.sink),
      .new_rd(new_rd_if.client),
      .copy_rd(copy_rd_if.client),
      .xlat(xlat_if.client),
      .wr_append(wr_append_if.client),
      .wr_copy(wr_copy_if.cancel_client),
      .fwd_k(fwd_k_if.buffer),
      .fwd_v(fwd_v_if.buffer),
      .ev(ev_if.source)
  );

endmodule
