// KV fetch

module sk_kv_fetch
  import sk_pkg::*;
  import sk_kv_fetch_pkg::*;
#(
    parameter int MAX_BURSTS   = 8,
    parameter int MAX_HEAD_DIM = 256
) (
    input logic               clk,
    input logic               rst_n,
          sk_cfg_if.core      cfg,
          sk_ctx_if.user      ctx,
          sk_axi_rd_if.master axi_r0,
          sk_axi_rd_if.master axi_r1,
          sk_rd_if.server     desc_rd,
          sk_rd_if.server     line_rd,
          sk_rd_if.server     q_rd,
          sk_rd_if.server     new_rd,
          sk_rd_if.server     copy_rd,
          sk_xlat_if.client   xlat,
          sk_beat_if.source   beat_k,
          sk_beat_if.source   beat_v,
          sk_event_if.source  ev,
          sk_stat_if.fetch    stat
);

  localparam int RegionWidth = (MAX_BURSTS > 1) ? $clog2(MAX_BURSTS) : 1;

  if (MAX_BURSTS < 1 || MAX_BURSTS > 8) begin : g_bursts_check
    $error("sk_kv_fetch MAX_BURSTS must be 1 to 8");
  end

  if (MAX_HEAD_DIM != 64 && MAX_HEAD_DIM != 128 && MAX_HEAD_DIM != 256) begin : g_dim_check
    $error("sk_kv_fetch MAX_HEAD_DIM must be 64, 128 or 256");
  end

  // Jobs
  logic           [       CONTEXTS-1:0] present;
  logic           [        ORDER_W-1:0] order             [       CONTEXTS];
  logic           [       CONTEXTS-1:0] gen;
  logic           [       CONTEXTS-1:0] dead;
  sk_fetch_job_t                        job               [       CONTEXTS];
  logic                                 xlat_fail;
  logic           [          CTX_W-1:0] xlat_fail_ctx;
  sk_status_e                           xlat_fail_status;
  logic           [          PORTS-1:0] bus_fail;
  logic           [          CTX_W-1:0] bus_fail_ctx      [          PORTS];
  logic           [          PORTS-1:0] bus_fail_gen;
  logic           [          PORTS-1:0] format_fail;
  logic           [          CTX_W-1:0] format_fail_ctx   [          PORTS];

  // Translation table
  sk_fetch_slot_t                       slot              [   TRANSLATIONS];
  sk_bte_t                              entry             [   TRANSLATIONS];
  logic           [   TRANSLATIONS-1:0] usable;
  logic           [   TRANSLATIONS-1:0] take;
  logic           [   TRANSLATIONS-1:0] alive;
  logic           [ XLAT_POINTER_W-1:0] tail;
  logic           [          PORTS-1:0] use_valid;
  logic           [   XLAT_INDEX_W-1:0] use_index         [          PORTS];
  logic           [          PORTS-1:0] finish_valid;
  logic           [   XLAT_INDEX_W-1:0] finish_index      [          PORTS];
  logic           [   TRANSLATIONS-1:0] outstanding       [          PORTS] [TAKES];

  // Bursts
  logic           [          PORTS-1:0] push_valid;
  logic           [          PORTS-1:0] push_ready;
  sk_rob_item_t                         push_item         [          PORTS];
  logic           [   XLAT_INDEX_W-1:0] burst_entry       [          PORTS];
  logic           [          PORTS-1:0] burst_take;
  logic           [          PORTS-1:0] region_free;
  logic           [    RegionWidth-1:0] region            [          PORTS];
  logic           [          PORTS-1:0] kv_valid;
  logic           [         ADDR_W-1:0] kv_addr           [          PORTS];
  logic           [                7:0] kv_len            [          PORTS];
  logic           [          PORTS-1:0] kv_taken;

  // Plane beats
  logic           [          PORTS-1:0] beat_valid;
  logic           [          PORTS-1:0] beat_ready;
  logic           [         DATA_W-1:0] beat_data         [          PORTS];
  sk_plane_t                            beat_plane        [          PORTS];
  logic           [          PORTS-1:0] beat_sop;
  logic           [          PORTS-1:0] beat_eop;
  logic           [          PORTS-1:0] beat_job_end;

  // Side reads
  logic           [          PORTS-1:0] side_valid;
  logic           [         ADDR_W-1:0] side_addr         [          PORTS];
  logic           [                7:0] side_len          [          PORTS];
  logic           [          PORTS-1:0] side_taken;

  // Returned beats
  logic           [          PORTS-1:0] r_kv_valid;
  logic           [          PORTS-1:0] r_side_valid;
  logic           [       AXI_ID_W-1:0] r_id              [          PORTS];
  logic           [         DATA_W-1:0] r_data            [          PORTS];
  logic           [          PORTS-1:0] r_error;
  logic           [          PORTS-1:0] r_last;

  // Control clients in arbitration order
  logic           [CONTROL_CLIENTS-1:0] control_req_valid;
  logic           [CONTROL_CLIENTS-1:0] control_req_ready;
  logic           [         ADDR_W-1:0] control_req_addr  [CONTROL_CLIENTS];
  logic           [        BEATS_W-1:0] control_req_beats [CONTROL_CLIENTS];
  logic           [          CTX_W-1:0] control_req_ctx   [CONTROL_CLIENTS];
  logic           [       CONTEXTS-1:0] control_req_cancel[CONTROL_CLIENTS];
  logic           [CONTROL_CLIENTS-1:0] control_rsp_drop;
  logic           [CONTROL_CLIENTS-1:0] control_rsp_valid;
  logic           [CONTROL_CLIENTS-1:0] control_rsp_ready;
  logic           [         DATA_W-1:0] control_rsp_data;
  logic                                 control_rsp_last;
  logic                                 control_rsp_error;
  logic                                 copy_rsp_valid;
  logic           [          PORTS-1:0] port_idle;

  sk_kv_fetch_jobs u_jobs (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx             (ctx),
      .present         (present),
      .order           (order),
      .gen             (gen),
      .dead            (dead),
      .job             (job),
      .xlat_fail       (xlat_fail),
      .xlat_fail_ctx   (xlat_fail_ctx),
      .xlat_fail_status(xlat_fail_status),
      .bus_fail        (bus_fail),
      .bus_fail_ctx    (bus_fail_ctx),
      .bus_fail_gen    (bus_fail_gen),
      .format_fail     (format_fail),
      .format_fail_ctx (format_fail_ctx),
      .ev              (ev)
  );

  sk_kv_fetch_xlat u_xlat (
      .clk             (clk),
      .rst_n           (rst_n),
      .present         (present),
      .order           (order),
      .gen             (gen),
      .dead            (dead),
      .job             (job),
      .xlat            (xlat),
      .use_valid       (use_valid),
      .use_index       (use_index),
      .finish_valid    (finish_valid),
      .finish_index    (finish_index),
      .outstanding     (outstanding),
      .slot            (slot),
      .entry           (entry),
      .usable          (usable),
      .take            (take),
      .alive           (alive),
      .tail            (tail),
      .xlat_fail       (xlat_fail),
      .xlat_fail_ctx   (xlat_fail_ctx),
      .xlat_fail_status(xlat_fail_status)
  );

  // Build one issue engine and reorder buffer per plane
  for (genvar port = 0; port < PORTS; port++) begin : g_plane
    sk_kv_fetch_issue #(
        .PLANE(port)
    ) u_issue (
        .clk            (clk),
        .rst_n          (rst_n),
        .kv_base        (cfg.kv_base),
        .frame_shift    (cfg.frame_shift),
        .present        (present),
        .order          (order),
        .gen            (gen),
        .dead           (dead),
        .job            (job),
        .slot           (slot),
        .entry          (entry),
        .usable         (usable),
        .take           (take),
        .alive          (alive),
        .tail           (tail),
        .use_valid      (use_valid[port]),
        .use_index      (use_index[port]),
        .finish_valid   (finish_valid[port]),
        .finish_index   (finish_index[port]),
        .format_fail    (format_fail[port]),
        .format_fail_ctx(format_fail_ctx[port]),
        .region_free    (region_free[port]),
        .push_ready     (push_ready[port]),
        .push_valid     (push_valid[port]),
        .push_item      (push_item[port]),
        .burst_entry    (burst_entry[port]),
        .burst_take     (burst_take[port]),
        .ar_valid       (kv_valid[port]),
        .ar_addr        (kv_addr[port]),
        .ar_len         (kv_len[port]),
        .ar_taken       (kv_taken[port])
    );

    sk_kv_fetch_rob #(
        .MAX_BURSTS(MAX_BURSTS)
    ) u_rob (
        .clk         (clk),
        .rst_n       (rst_n),
        .push_valid  (push_valid[port]),
        .push_ready  (push_ready[port]),
        .push_item   (push_item[port]),
        .burst_entry (burst_entry[port]),
        .burst_take  (burst_take[port]),
        .region_free (region_free[port]),
        .region      (region[port]),
        .r_valid     (r_kv_valid[port]),
        .r_region    (RegionWidth'(r_id[port])),
        .r_data      (r_data[port]),
        .r_error     (r_error[port]),
        .gen         (gen),
        .dead        (dead),
        .outstanding (outstanding[port]),
        .bus_fail    (bus_fail[port]),
        .bus_fail_ctx(bus_fail_ctx[port]),
        .bus_fail_gen(bus_fail_gen[port]),
        .beat_valid  (beat_valid[port]),
        .beat_ready  (beat_ready[port]),
        .beat_data   (beat_data[port]),
        .beat_plane  (beat_plane[port]),
        .beat_sop    (beat_sop[port]),
        .beat_eop    (beat_eop[port]),
        .beat_job_end(beat_job_end[port])
    );
  end

  // Drive plane streams towards the decoders
  assign beat_k.valid = beat_valid[0];
  assign beat_k.data = beat_data[0];
  assign beat_k.plane = beat_plane[0];
  assign beat_k.sop = beat_sop[0];
  assign beat_k.eop = beat_eop[0];
  assign beat_k.job_end = beat_job_end[0];
  assign beat_v.valid = beat_valid[1];
  assign beat_v.data = beat_data[1];
  assign beat_v.plane = beat_plane[1];
  assign beat_v.sop = beat_sop[1];
  assign beat_v.eop = beat_eop[1];
  assign beat_v.job_end = beat_job_end[1];
  assign beat_ready = {beat_v.ready, beat_k.ready};

  // Serve control reads on port 0 and copy reads on port 1
  assign control_req_valid = {
    new_rd.req_valid, q_rd.req_valid, line_rd.req_valid, desc_rd.req_valid
  };
  assign control_req_addr = '{desc_rd.req_addr, line_rd.req_addr, q_rd.req_addr, new_rd.req_addr};
  assign control_req_beats = '{
          desc_rd.req_beats,
          line_rd.req_beats,
          q_rd.req_beats,
          new_rd.req_beats
      };
  assign control_req_ctx = '{desc_rd.req_ctx, line_rd.req_ctx, q_rd.req_ctx, new_rd.req_ctx};
  assign control_req_cancel = '{
          desc_rd.req_cancel,
          line_rd.req_cancel,
          q_rd.req_cancel,
          new_rd.req_cancel
      };
  assign control_rsp_ready = {
    new_rd.rsp_ready, q_rd.rsp_ready, line_rd.rsp_ready, desc_rd.rsp_ready
  };
  assign desc_rd.req_ready = control_req_ready[0];
  assign line_rd.req_ready = control_req_ready[1];
  assign q_rd.req_ready = control_req_ready[2];
  assign new_rd.req_ready = control_req_ready[3];
  assign desc_rd.rsp_valid = control_rsp_valid[0];
  assign line_rd.rsp_valid = control_rsp_valid[1];
  assign q_rd.rsp_valid = control_rsp_valid[2];
  assign new_rd.rsp_valid = control_rsp_valid[3];
  assign desc_rd.rsp_data = control_rsp_data;
  assign line_rd.rsp_data = control_rsp_data;
  assign q_rd.rsp_data = control_rsp_data;
  assign new_rd.rsp_data = control_rsp_data;
  assign desc_rd.rsp_last = control_rsp_last;
  assign line_rd.rsp_last = control_rsp_last;
  assign q_rd.rsp_last = control_rsp_last;
  assign new_rd.rsp_last = control_rsp_last;
  assign desc_rd.rsp_error = control_rsp_error;
  assign line_rd.rsp_error = control_rsp_error;
  assign q_rd.rsp_error = control_rsp_error;
  assign new_rd.rsp_error = control_rsp_error;
  assign desc_rd.rsp_drop = control_rsp_drop[0];
  assign line_rd.rsp_drop = control_rsp_drop[1];
  assign q_rd.rsp_drop = control_rsp_drop[2];
  assign new_rd.rsp_drop = control_rsp_drop[3];

  sk_kv_fetch_side #(
      .CLIENTS     (CONTROL_CLIENTS),
      .BUFFER_BEATS(CONTROL_BEATS)
  ) u_control (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (control_req_valid),
      .req_ready (control_req_ready),
      .req_addr  (control_req_addr),
      .req_beats (control_req_beats),
      .req_ctx   (control_req_ctx),
      .req_cancel(control_req_cancel),
      .rsp_valid (control_rsp_valid),
      .rsp_ready (control_rsp_ready),
      .rsp_data  (control_rsp_data),
      .rsp_last  (control_rsp_last),
      .rsp_error (control_rsp_error),
      .rsp_drop  (control_rsp_drop),
      .ar_valid  (side_valid[0]),
      .ar_addr   (side_addr[0]),
      .ar_len    (side_len[0]),
      .ar_taken  (side_taken[0]),
      .r_valid   (r_side_valid[0]),
      .r_data    (r_data[0]),
      .r_error   (r_error[0]),
      .r_last    (r_last[0])
  );

  sk_kv_fetch_side #(
      .CLIENTS     (1),
      .BUFFER_BEATS(COPY_BEATS)
  ) u_copy (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (copy_rd.req_valid),
      .req_ready (copy_rd.req_ready),
      .req_addr  ('{copy_rd.req_addr}),
      .req_beats ('{copy_rd.req_beats}),
      .req_ctx   ('{copy_rd.req_ctx}),
      .req_cancel('{copy_rd.req_cancel}),
      .rsp_valid (copy_rsp_valid),
      .rsp_ready (copy_rd.rsp_ready),
      .rsp_data  (copy_rd.rsp_data),
      .rsp_last  (copy_rd.rsp_last),
      .rsp_error (copy_rd.rsp_error),
      .rsp_drop  (copy_rd.rsp_drop),
      .ar_valid  (side_valid[1]),
      .ar_addr   (side_addr[1]),
      .ar_len    (side_len[1]),
      .ar_taken  (side_taken[1]),
      .r_valid   (r_side_valid[1]),
      .r_data    (r_data[1]),
      .r_error   (r_error[1]),
      .r_last    (r_last[1])
  );

  assign copy_rd.rsp_valid = copy_rsp_valid;

  // Connect the AXI ports
  sk_kv_fetch_port #(
      .SIDE_ID(RD_ID_CONTROL)
  ) u_port0 (
      .clk         (clk),
      .rst_n       (rst_n),
      .axi         (axi_r0),
      .kv_valid    (kv_valid[0]),
      .kv_id       (AXI_ID_W'(region[0])),
      .kv_addr     (kv_addr[0]),
      .kv_len      (kv_len[0]),
      .kv_taken    (kv_taken[0]),
      .side_valid  (side_valid[0]),
      .side_addr   (side_addr[0]),
      .side_len    (side_len[0]),
      .side_taken  (side_taken[0]),
      .r_kv_valid  (r_kv_valid[0]),
      .r_side_valid(r_side_valid[0]),
      .r_id        (r_id[0]),
      .r_data      (r_data[0]),
      .r_error     (r_error[0]),
      .r_last      (r_last[0]),
      .read_beat   (stat.read_beat[0]),
      .idle        (port_idle[0])
  );

  sk_kv_fetch_port #(
      .SIDE_ID(RD_ID_COPY)
  ) u_port1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .axi         (axi_r1),
      .kv_valid    (kv_valid[1]),
      .kv_id       (AXI_ID_W'(region[1])),
      .kv_addr     (kv_addr[1]),
      .kv_len      (kv_len[1]),
      .kv_taken    (kv_taken[1]),
      .side_valid  (side_valid[1]),
      .side_addr   (side_addr[1]),
      .side_len    (side_len[1]),
      .side_taken  (side_taken[1]),
      .r_kv_valid  (r_kv_valid[1]),
      .r_side_valid(r_side_valid[1]),
      .r_id        (r_id[1]),
      .r_data      (r_data[1]),
      .r_error     (r_error[1]),
      .r_last      (r_last[1]),
      .read_beat   (stat.read_beat[1]),
      .idle        (port_idle[1])
  );

  // Report both read ports idle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.read_idle <= 1'b1;
    end else begin
      stat.read_idle <= &port_idle;
    end
  end

endmodule
