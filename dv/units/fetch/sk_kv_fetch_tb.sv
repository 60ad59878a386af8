// KV fetch testbench top

module sk_kv_fetch_tb
  import sk_pkg::*;
#(
    parameter int MAX_BURSTS   = 8,
    parameter int MAX_HEAD_DIM = 256
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [           ADDR_W-1:0] kv_base,
    input  logic [                  5:0] frame_shift,
    input  logic                         ctx0_valid,
    input  logic                         ctx0_kill,
    input  logic [  $bits(sk_job_t)-1:0] ctx0_job,
    input  logic                         ctx1_valid,
    input  logic                         ctx1_kill,
    input  logic [  $bits(sk_job_t)-1:0] ctx1_job,
    output logic [         AXI_ID_W-1:0] r0_arid,
    output logic [           ADDR_W-1:0] r0_araddr,
    output logic [                  7:0] r0_arlen,
    output logic [                  2:0] r0_arsize,
    output logic [                  1:0] r0_arburst,
    output logic                         r0_arvalid,
    input  logic                         r0_arready,
    input  logic [         AXI_ID_W-1:0] r0_rid,
    input  logic [           DATA_W-1:0] r0_rdata,
    input  logic [                  1:0] r0_rresp,
    input  logic                         r0_rlast,
    input  logic                         r0_rvalid,
    output logic                         r0_rready,
    output logic [         AXI_ID_W-1:0] r1_arid,
    output logic [           ADDR_W-1:0] r1_araddr,
    output logic [                  7:0] r1_arlen,
    output logic [                  2:0] r1_arsize,
    output logic [                  1:0] r1_arburst,
    output logic                         r1_arvalid,
    input  logic                         r1_arready,
    input  logic [         AXI_ID_W-1:0] r1_rid,
    input  logic [           DATA_W-1:0] r1_rdata,
    input  logic [                  1:0] r1_rresp,
    input  logic                         r1_rlast,
    input  logic                         r1_rvalid,
    output logic                         r1_rready,
    input  logic                         desc_req_valid,
    output logic                         desc_req_ready,
    input  logic [           ADDR_W-1:0] desc_req_addr,
    input  logic [          BEATS_W-1:0] desc_req_beats,
    output logic                         desc_rsp_valid,
    input  logic                         desc_rsp_ready,
    output logic [           DATA_W-1:0] desc_rsp_data,
    output logic                         desc_rsp_last,
    output logic                         desc_rsp_error,
    input  logic                         line_req_valid,
    output logic                         line_req_ready,
    input  logic [           ADDR_W-1:0] line_req_addr,
    input  logic [          BEATS_W-1:0] line_req_beats,
    output logic                         line_rsp_valid,
    input  logic                         line_rsp_ready,
    output logic [           DATA_W-1:0] line_rsp_data,
    output logic                         line_rsp_last,
    input  logic                         q_req_valid,
    output logic                         q_req_ready,
    input  logic [           ADDR_W-1:0] q_req_addr,
    input  logic [          BEATS_W-1:0] q_req_beats,
    input  logic [            CTX_W-1:0] q_req_ctx,
    input  logic [         CONTEXTS-1:0] q_req_cancel,
    output logic                         q_rsp_valid,
    input  logic                         q_rsp_ready,
    output logic [           DATA_W-1:0] q_rsp_data,
    output logic                         q_rsp_last,
    output logic                         q_rsp_error,
    output logic                         q_rsp_drop,
    input  logic                         copy_req_valid,
    output logic                         copy_req_ready,
    input  logic [           ADDR_W-1:0] copy_req_addr,
    input  logic [          BEATS_W-1:0] copy_req_beats,
    output logic                         copy_rsp_valid,
    input  logic                         copy_rsp_ready,
    output logic [           DATA_W-1:0] copy_rsp_data,
    output logic                         copy_rsp_last,
    output logic                         copy_rsp_error,
    output logic                         xlat_req_valid,
    input  logic                         xlat_req_ready,
    output logic [            SEQ_W-1:0] xlat_req_seq,
    output logic [          LAYER_W-1:0] xlat_req_layer,
    output logic [           HEAD_W-1:0] xlat_req_kv_head,
    output logic [          BLOCK_W-1:0] xlat_req_block,
    output logic [           ADDR_W-1:0] xlat_req_bt_addr,
    input  logic                         xlat_rsp_valid,
    input  logic [            BTE_W-1:0] xlat_rsp_entry,
    input  logic [          EPOCH_W-1:0] xlat_rsp_epoch,
    input  logic                         xlat_rsp_invalid,
    input  logic                         xlat_rsp_bus_error,
    output logic                         xlat_release_valid,
    output logic [          EPOCH_W-1:0] xlat_release_epoch,
    input  logic [          EPOCH_W-1:0] xlat_epoch,
    output logic                         beat_k_valid,
    input  logic                         beat_k_ready,
    output logic [           DATA_W-1:0] beat_k_data,
    output logic [$bits(sk_plane_t)-1:0] beat_k_plane,
    output logic                         beat_k_sop,
    output logic                         beat_k_eop,
    output logic                         beat_k_job_end,
    output logic                         beat_v_valid,
    input  logic                         beat_v_ready,
    output logic [           DATA_W-1:0] beat_v_data,
    output logic [$bits(sk_plane_t)-1:0] beat_v_plane,
    output logic                         beat_v_sop,
    output logic                         beat_v_eop,
    output logic                         beat_v_job_end,
    output logic                         ev_valid,
    output logic [            JOB_W-1:0] ev_job,
    output logic [                  2:0] ev_kind,
    output logic [                  7:0] ev_status,
    output logic [                  1:0] read_beat,
    output logic                         read_idle
);

  sk_cfg_if cfg ();
  sk_ctx_if contexts ();
  sk_axi_rd_if axi_r0 ();
  sk_axi_rd_if axi_r1 ();
  sk_rd_if desc_rd ();
  sk_rd_if line_rd ();
  sk_rd_if q_rd ();
  sk_rd_if new_rd ();
  sk_rd_if copy_rd ();
  sk_xlat_if xlat ();
  sk_beat_if beat_k ();
  sk_beat_if beat_v ();
  sk_event_if ev ();
  sk_stat_if stat ();

  // Configuration and contexts
  assign cfg.kv_base = kv_base;
  assign cfg.frame_shift = frame_shift;
  assign contexts.ctx[0].valid = ctx0_valid;
  assign contexts.ctx[0].q_ready = 1'b1;
  assign contexts.ctx[0].kill = ctx0_kill;
  assign contexts.ctx[0].job = ctx0_job;
  assign contexts.ctx[1].valid = ctx1_valid;
  assign contexts.ctx[1].q_ready = 1'b1;
  assign contexts.ctx[1].kill = ctx1_kill;
  assign contexts.ctx[1].job = ctx1_job;

  // Read port 0
  assign r0_arid = axi_r0.arid;
  assign r0_araddr = axi_r0.araddr;
  assign r0_arlen = axi_r0.arlen;
  assign r0_arsize = axi_r0.arsize;
  assign r0_arburst = axi_r0.arburst;
  assign r0_arvalid = axi_r0.arvalid;
  assign axi_r0.arready = r0_arready;
  assign axi_r0.rid = r0_rid;
  assign axi_r0.rdata = r0_rdata;
  assign axi_r0.rresp = r0_rresp;
  assign axi_r0.rlast = r0_rlast;
  assign axi_r0.rvalid = r0_rvalid;
  assign r0_rready = axi_r0.rready;

  // Read port 1
  assign r1_arid = axi_r1.arid;
  assign r1_araddr = axi_r1.araddr;
  assign r1_arlen = axi_r1.arlen;
  assign r1_arsize = axi_r1.arsize;
  assign r1_arburst = axi_r1.arburst;
  assign r1_arvalid = axi_r1.arvalid;
  assign axi_r1.arready = r1_arready;
  assign axi_r1.rid = r1_rid;
  assign axi_r1.rdata = r1_rdata;
  assign axi_r1.rresp = r1_rresp;
  assign axi_r1.rlast = r1_rlast;
  assign axi_r1.rvalid = r1_rvalid;
  assign r1_rready = axi_r1.rready;

  // Descriptor and line reads
  assign desc_rd.req_valid = desc_req_valid;
  assign desc_req_ready = desc_rd.req_ready;
  assign desc_rd.req_addr = desc_req_addr;
  assign desc_rd.req_beats = desc_req_beats;
  assign desc_rd.req_ctx = '0;
  assign desc_rd.req_cancel = '0;
  assign desc_rsp_valid = desc_rd.rsp_valid;
  assign desc_rd.rsp_ready = desc_rsp_ready;
  assign desc_rsp_data = desc_rd.rsp_data;
  assign desc_rsp_last = desc_rd.rsp_last;
  assign desc_rsp_error = desc_rd.rsp_error;
  assign line_rd.req_valid = line_req_valid;
  assign line_req_ready = line_rd.req_ready;
  assign line_rd.req_addr = line_req_addr;
  assign line_rd.req_beats = line_req_beats;
  assign line_rd.req_ctx = '0;
  assign line_rd.req_cancel = '0;
  assign line_rsp_valid = line_rd.rsp_valid;
  assign line_rd.rsp_ready = line_rsp_ready;
  assign line_rsp_data = line_rd.rsp_data;
  assign line_rsp_last = line_rd.rsp_last;

  // Query reads share the control arbiter with the descriptor reads
  assign q_rd.req_valid = q_req_valid;
  assign q_req_ready = q_rd.req_ready;
  assign q_rd.req_addr = q_req_addr;
  assign q_rd.req_beats = q_req_beats;
  assign q_rd.req_ctx = q_req_ctx;
  assign q_rd.req_cancel = q_req_cancel;
  assign q_rsp_valid = q_rd.rsp_valid;
  assign q_rd.rsp_ready = q_rsp_ready;
  assign q_rsp_data = q_rd.rsp_data;
  assign q_rsp_last = q_rd.rsp_last;
  assign q_rsp_error = q_rd.rsp_error;
  assign q_rsp_drop = q_rd.rsp_drop;

  assign new_rd.req_valid = 1'b0;
  assign new_rd.req_addr = '0;
  assign new_rd.req_beats = '0;
  assign new_rd.req_ctx = '0;
  assign new_rd.req_cancel = '0;
  assign new_rd.rsp_ready = 1'b1;

  // Copy reads
  assign copy_rd.req_valid = copy_req_valid;
  assign copy_req_ready = copy_rd.req_ready;
  assign copy_rd.req_addr = copy_req_addr;
  assign copy_rd.req_beats = copy_req_beats;
  assign copy_rd.req_ctx = '0;
  assign copy_rd.req_cancel = '0;
  assign copy_rsp_valid = copy_rd.rsp_valid;
  assign copy_rd.rsp_ready = copy_rsp_ready;
  assign copy_rsp_data = copy_rd.rsp_data;
  assign copy_rsp_last = copy_rd.rsp_last;
  assign copy_rsp_error = copy_rd.rsp_error;

  // Translations
  assign xlat_req_valid = xlat.req_valid;
  assign xlat.req_ready = xlat_req_ready;
  assign xlat_req_seq = xlat.req_seq;
  assign xlat_req_layer = xlat.req_layer;
  assign xlat_req_kv_head = xlat.req_kv_head;
  assign xlat_req_block = xlat.req_block;
  assign xlat_req_bt_addr = xlat.req_bt_addr;
  assign xlat.rsp_valid = xlat_rsp_valid;
  assign xlat.rsp_entry = xlat_rsp_entry;
  assign xlat.rsp_epoch = xlat_rsp_epoch;
  assign xlat.rsp_invalid = xlat_rsp_invalid;
  assign xlat.rsp_bus_error = xlat_rsp_bus_error;
  assign xlat_release_valid = xlat.release_valid;
  assign xlat_release_epoch = xlat.release_epoch;
  assign xlat.epoch = xlat_epoch;

  // Plane beats
  assign beat_k_valid = beat_k.valid;
  assign beat_k.ready = beat_k_ready;
  assign beat_k_data = beat_k.data;
  assign beat_k_plane = beat_k.plane;
  assign beat_k_sop = beat_k.sop;
  assign beat_k_eop = beat_k.eop;
  assign beat_k_job_end = beat_k.job_end;
  assign beat_v_valid = beat_v.valid;
  assign beat_v.ready = beat_v_ready;
  assign beat_v_data = beat_v.data;
  assign beat_v_plane = beat_v.plane;
  assign beat_v_sop = beat_v.sop;
  assign beat_v_eop = beat_v.eop;
  assign beat_v_job_end = beat_v.job_end;

  // Events and counters
  assign ev_valid = ev.valid;
  assign ev_job = ev.job;
  assign ev_kind = ev.kind;
  assign ev_status = ev.status;
  assign read_beat = stat.read_beat;
  assign read_idle = stat.read_idle;

  sk_kv_fetch #(
      .MAX_BURSTS  (MAX_BURSTS),
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_fetch (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg.core),
      .ctx    (contexts.user),
      .axi_r0 (axi_r0.master),
      .axi_r1 (axi_r1.master),
      .desc_rd(desc_rd.server),
      .line_rd(line_rd.server),
      .q_rd   (q_rd.server),
      .new_rd (new_rd.server),
      .copy_rd(copy_rd.server),
      .xlat   (xlat.client),
      .beat_k (beat_k.source),
      .beat_v (beat_v.source),
      .ev     (ev.source),
      .stat   (stat.fetch)
  );

endmodule
