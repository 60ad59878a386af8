// KV fetch synthesis wrapper

module sk_syn_kv_fetch
  import sk_pkg::*;
#(
    parameter int MAX_BURSTS   = 8,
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

    // AXI4 read master 0
    output logic [AXI_ID_W-1:0] axi_r0_arid,
    output logic [ADDR_W-1:0] axi_r0_araddr,
    output logic [7:0] axi_r0_arlen,
    output logic [2:0] axi_r0_arsize,
    output logic [1:0] axi_r0_arburst,
    output logic axi_r0_arlock,
    output logic [3:0] axi_r0_arcache,
    output logic [2:0] axi_r0_arprot,
    output logic axi_r0_arvalid,
    input logic axi_r0_arready,
    input logic [AXI_ID_W-1:0] axi_r0_rid,
    input logic [DATA_W-1:0] axi_r0_rdata,
    input logic [1:0] axi_r0_rresp,
    input logic axi_r0_rlast,
    input logic axi_r0_rvalid,
    output logic axi_r0_rready,

    // AXI4 read master 1
    output logic [AXI_ID_W-1:0] axi_r1_arid,
    output logic [ADDR_W-1:0] axi_r1_araddr,
    output logic [7:0] axi_r1_arlen,
    output logic [2:0] axi_r1_arsize,
    output logic [1:0] axi_r1_arburst,
    output logic axi_r1_arlock,
    output logic [3:0] axi_r1_arcache,
    output logic [2:0] axi_r1_arprot,
    output logic axi_r1_arvalid,
    input logic axi_r1_arready,
    input logic [AXI_ID_W-1:0] axi_r1_rid,
    input logic [DATA_W-1:0] axi_r1_rdata,
    input logic [1:0] axi_r1_rresp,
    input logic axi_r1_rlast,
    input logic axi_r1_rvalid,
    output logic axi_r1_rready,

    // Descriptor reads
    input logic desc_rd_req_valid,
    input logic [ADDR_W-1:0] desc_rd_req_addr,
    input logic [BEATS_W-1:0] desc_rd_req_beats,
    input logic [CTX_W-1:0] desc_rd_req_ctx,
    input logic [CONTEXTS-1:0] desc_rd_req_cancel,
    output logic desc_rd_req_ready,
    output logic desc_rd_rsp_valid,
    input logic desc_rd_rsp_ready,
    output logic [DATA_W-1:0] desc_rd_rsp_data,
    output logic desc_rd_rsp_last,
    output logic desc_rd_rsp_error,
    output logic desc_rd_rsp_drop,

    // Block-table line reads
    input logic line_rd_req_valid,
    input logic [ADDR_W-1:0] line_rd_req_addr,
    input logic [BEATS_W-1:0] line_rd_req_beats,
    input logic [CTX_W-1:0] line_rd_req_ctx,
    input logic [CONTEXTS-1:0] line_rd_req_cancel,
    output logic line_rd_req_ready,
    output logic line_rd_rsp_valid,
    input logic line_rd_rsp_ready,
    output logic [DATA_W-1:0] line_rd_rsp_data,
    output logic line_rd_rsp_last,
    output logic line_rd_rsp_error,
    output logic line_rd_rsp_drop,

    // Q reads
    input logic q_rd_req_valid,
    input logic [ADDR_W-1:0] q_rd_req_addr,
    input logic [BEATS_W-1:0] q_rd_req_beats,
    input logic [CTX_W-1:0] q_rd_req_ctx,
    input logic [CONTEXTS-1:0] q_rd_req_cancel,
    output logic q_rd_req_ready,
    output logic q_rd_rsp_valid,
    input logic q_rd_rsp_ready,
    output logic [DATA_W-1:0] q_rd_rsp_data,
    output logic q_rd_rsp_last,
    output logic q_rd_rsp_error,
    output logic q_rd_rsp_drop,

    // New-row reads
    input logic new_rd_req_valid,
    input logic [ADDR_W-1:0] new_rd_req_addr,
    input logic [BEATS_W-1:0] new_rd_req_beats,
    input logic [CTX_W-1:0] new_rd_req_ctx,
    input logic [CONTEXTS-1:0] new_rd_req_cancel,
    output logic new_rd_req_ready,
    output logic new_rd_rsp_valid,
    input logic new_rd_rsp_ready,
    output logic [DATA_W-1:0] new_rd_rsp_data,
    output logic new_rd_rsp_last,
    output logic new_rd_rsp_error,
    output logic new_rd_rsp_drop,

    // Copy reads
    input logic copy_rd_req_valid,
    input logic [ADDR_W-1:0] copy_rd_req_addr,
    input logic [BEATS_W-1:0] copy_rd_req_beats,
    input logic [CTX_W-1:0] copy_rd_req_ctx,
    input logic [CONTEXTS-1:0] copy_rd_req_cancel,
    output logic copy_rd_req_ready,
    output logic copy_rd_rsp_valid,
    input logic copy_rd_rsp_ready,
    output logic [DATA_W-1:0] copy_rd_rsp_data,
    output logic copy_rd_rsp_last,
    output logic copy_rd_rsp_error,
    output logic copy_rd_rsp_drop,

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

    // K beats
    output logic beat_k_valid,
    output logic [DATA_W-1:0] beat_k_data,
    output sk_plane_t beat_k_plane,
    output logic beat_k_sop,
    output logic beat_k_eop,
    output logic beat_k_job_end,
    input logic beat_k_ready,

    // V beats
    output logic beat_v_valid,
    output logic [DATA_W-1:0] beat_v_data,
    output sk_plane_t beat_v_plane,
    output logic beat_v_sop,
    output logic beat_v_eop,
    output logic beat_v_job_end,
    input logic beat_v_ready,

    // Events
    output logic ev_valid,
    output logic [JOB_W-1:0] ev_job,
    output sk_event_e ev_kind,
    output sk_status_e ev_status,
    output logic [63:0] ev_data,

    // Status and counters
    output logic [1:0] stat_read_beat
);

  // Unit interfaces
  sk_cfg_if cfg_if ();
  sk_ctx_if ctx_if ();
  sk_axi_rd_if axi_r0_if ();
  sk_axi_rd_if axi_r1_if ();
  sk_rd_if desc_rd_if ();
  sk_rd_if line_rd_if ();
  sk_rd_if q_rd_if ();
  sk_rd_if new_rd_if ();
  sk_rd_if copy_rd_if ();
  sk_xlat_if xlat_if ();
  sk_beat_if beat_k_if ();
  sk_beat_if beat_v_if ();
  sk_event_if ev_if ();
  sk_stat_if stat_if ();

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

  // Connect AXI4 read master 0
  assign axi_r0_arid = axi_r0_if.arid;
  assign axi_r0_araddr = axi_r0_if.araddr;
  assign axi_r0_arlen = axi_r0_if.arlen;
  assign axi_r0_arsize = axi_r0_if.arsize;
  assign axi_r0_arburst = axi_r0_if.arburst;
  assign axi_r0_arlock = axi_r0_if.arlock;
  assign axi_r0_arcache = axi_r0_if.arcache;
  assign axi_r0_arprot = axi_r0_if.arprot;
  assign axi_r0_arvalid = axi_r0_if.arvalid;
  assign axi_r0_if.arready = axi_r0_arready;
  assign axi_r0_if.rid = axi_r0_rid;
  assign axi_r0_if.rdata = axi_r0_rdata;
  assign axi_r0_if.rresp = axi_r0_rresp;
  assign axi_r0_if.rlast = axi_r0_rlast;
  assign axi_r0_if.rvalid = axi_r0_rvalid;
  assign axi_r0_rready = axi_r0_if.rready;

  // Connect AXI4 read master 1
  assign axi_r1_arid = axi_r1_if.arid;
  assign axi_r1_araddr = axi_r1_if.araddr;
  assign axi_r1_arlen = axi_r1_if.arlen;
  assign axi_r1_arsize = axi_r1_if.arsize;
  assign axi_r1_arburst = axi_r1_if.arburst;
  assign axi_r1_arlock = axi_r1_if.arlock;
  assign axi_r1_arcache = axi_r1_if.arcache;
  assign axi_r1_arprot = axi_r1_if.arprot;
  assign axi_r1_arvalid = axi_r1_if.arvalid;
  assign axi_r1_if.arready = axi_r1_arready;
  assign axi_r1_if.rid = axi_r1_rid;
  assign axi_r1_if.rdata = axi_r1_rdata;
  assign axi_r1_if.rresp = axi_r1_rresp;
  assign axi_r1_if.rlast = axi_r1_rlast;
  assign axi_r1_if.rvalid = axi_r1_rvalid;
  assign axi_r1_rready = axi_r1_if.rready;

  // Connect descriptor reads
  assign desc_rd_if.req_valid = desc_rd_req_valid;
  assign desc_rd_if.req_addr = desc_rd_req_addr;
  assign desc_rd_if.req_beats = desc_rd_req_beats;
  assign desc_rd_if.req_ctx = desc_rd_req_ctx;
  assign desc_rd_if.req_cancel = desc_rd_req_cancel;
  assign desc_rd_req_ready = desc_rd_if.req_ready;
  assign desc_rd_rsp_valid = desc_rd_if.rsp_valid;
  assign desc_rd_if.rsp_ready = desc_rd_rsp_ready;
  assign desc_rd_rsp_data = desc_rd_if.rsp_data;
  assign desc_rd_rsp_last = desc_rd_if.rsp_last;
  assign desc_rd_rsp_error = desc_rd_if.rsp_error;
  assign desc_rd_rsp_drop = desc_rd_if.rsp_drop;

  // Connect block-table line reads
  assign line_rd_if.req_valid = line_rd_req_valid;
  assign line_rd_if.req_addr = line_rd_req_addr;
  assign line_rd_if.req_beats = line_rd_req_beats;
  assign line_rd_if.req_ctx = line_rd_req_ctx;
  assign line_rd_if.req_cancel = line_rd_req_cancel;
  assign line_rd_req_ready = line_rd_if.req_ready;
  assign line_rd_rsp_valid = line_rd_if.rsp_valid;
  assign line_rd_if.rsp_ready = line_rd_rsp_ready;
  assign line_rd_rsp_data = line_rd_if.rsp_data;
  assign line_rd_rsp_last = line_rd_if.rsp_last;
  assign line_rd_rsp_error = line_rd_if.rsp_error;
  assign line_rd_rsp_drop = line_rd_if.rsp_drop;

  // Connect Q reads
  assign q_rd_if.req_valid = q_rd_req_valid;
  assign q_rd_if.req_addr = q_rd_req_addr;
  assign q_rd_if.req_beats = q_rd_req_beats;
  assign q_rd_if.req_ctx = q_rd_req_ctx;
  assign q_rd_if.req_cancel = q_rd_req_cancel;
  assign q_rd_req_ready = q_rd_if.req_ready;
  assign q_rd_rsp_valid = q_rd_if.rsp_valid;
  assign q_rd_if.rsp_ready = q_rd_rsp_ready;
  assign q_rd_rsp_data = q_rd_if.rsp_data;
  assign q_rd_rsp_last = q_rd_if.rsp_last;
  assign q_rd_rsp_error = q_rd_if.rsp_error;
  assign q_rd_rsp_drop = q_rd_if.rsp_drop;

  // Connect new-row reads
  assign new_rd_if.req_valid = new_rd_req_valid;
  assign new_rd_if.req_addr = new_rd_req_addr;
  assign new_rd_if.req_beats = new_rd_req_beats;
  assign new_rd_if.req_ctx = new_rd_req_ctx;
  assign new_rd_if.req_cancel = new_rd_req_cancel;
  assign new_rd_req_ready = new_rd_if.req_ready;
  assign new_rd_rsp_valid = new_rd_if.rsp_valid;
  assign new_rd_if.rsp_ready = new_rd_rsp_ready;
  assign new_rd_rsp_data = new_rd_if.rsp_data;
  assign new_rd_rsp_last = new_rd_if.rsp_last;
  assign new_rd_rsp_error = new_rd_if.rsp_error;
  assign new_rd_rsp_drop = new_rd_if.rsp_drop;

  // Connect copy reads
  assign copy_rd_if.req_valid = copy_rd_req_valid;
  assign copy_rd_if.req_addr = copy_rd_req_addr;
  assign copy_rd_if.req_beats = copy_rd_req_beats;
  assign copy_rd_if.req_ctx = copy_rd_req_ctx;
  assign copy_rd_if.req_cancel = copy_rd_req_cancel;
  assign copy_rd_req_ready = copy_rd_if.req_ready;
  assign copy_rd_rsp_valid = copy_rd_if.rsp_valid;
  assign copy_rd_if.rsp_ready = copy_rd_rsp_ready;
  assign copy_rd_rsp_data = copy_rd_if.rsp_data;
  assign copy_rd_rsp_last = copy_rd_if.rsp_last;
  assign copy_rd_rsp_error = copy_rd_if.rsp_error;
  assign copy_rd_rsp_drop = copy_rd_if.rsp_drop;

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

  // Connect K beats
  assign beat_k_valid = beat_k_if.valid;
  assign beat_k_data = beat_k_if.data;
  assign beat_k_plane = beat_k_if.plane;
  assign beat_k_sop = beat_k_if.sop;
  assign beat_k_eop = beat_k_if.eop;
  assign beat_k_job_end = beat_k_if.job_end;
  assign beat_k_if.ready = beat_k_ready;

  // Connect V beats
  assign beat_v_valid = beat_v_if.valid;
  assign beat_v_data = beat_v_if.data;
  assign beat_v_plane = beat_v_if.plane;
  assign beat_v_sop = beat_v_if.sop;
  assign beat_v_eop = beat_v_if.eop;
  assign beat_v_job_end = beat_v_if.job_end;
  assign beat_v_if.ready = beat_v_ready;

  // Connect events
  assign ev_valid = ev_if.valid;
  assign ev_job = ev_if.job;
  assign ev_kind = ev_if.kind;
  assign ev_status = ev_if.status;
  assign ev_data = ev_if.data;

  // Connect status and counters
  assign stat_read_beat = stat_if.read_beat;

  // Instantiate the unit
  sk_kv_fetch #(
      .MAX_BURSTS  (MAX_BURSTS),
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_kv_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_if.core),
      .ctx(ctx_if.user),
      .axi_r0(axi_r0_if.master),
      .axi_r1(axi_r1_if.master),
      .desc_rd(desc_rd_if.server),
      .line_rd(line_rd_if.server),
      .q_rd(q_rd_if.server),
      .new_rd(new_rd_if.server),
      .copy_rd(copy_rd_if.server),
      .xlat(xlat_if.client),
      .beat_k(beat_k_if.source),
      .beat_v(beat_v_if.source),
      .ev(ev_if.source),
      .stat(stat_if.fetch)
  );

endmodule
