// Append and page copy test harness

module sk_append_copy_tb
  import sk_pkg::*;
#(
    parameter int MAX_HEAD_DIM = 256
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [          ADDR_W-1:0] kv_base,
    input  logic [                 5:0] frame_shift,
    input  logic [        CONTEXTS-1:0] ctx_valid,
    input  logic [        CONTEXTS-1:0] ctx_kill,
    input  logic [  CONTEXTS*JOB_W-1:0] ctx_job,
    input  logic [CONTEXTS*TOKEN_W-1:0] ctx_qpos0,
    input  logic [      CONTEXTS*5-1:0] ctx_new_rows,
    input  logic [      CONTEXTS*2-1:0] ctx_head_dim,
    input  logic [      CONTEXTS*2-1:0] ctx_page,
    input  logic [        CONTEXTS-1:0] ctx_fp8,
    input  logic [ CONTEXTS*FP32_W-1:0] ctx_k_inv_scale,
    input  logic [ CONTEXTS*FP32_W-1:0] ctx_v_inv_scale,
    input  logic [ CONTEXTS*ADDR_W-1:0] ctx_new_addr,
    input  logic [  CONTEXTS*SEQ_W-1:0] ctx_seq,
    output logic [        CONTEXTS-1:0] append_busy,
    input  logic                        cmd_valid,
    output logic                        cmd_ready,
    input  logic [           JOB_W-1:0] cmd_job,
    input  logic                        cmd_compress,
    input  logic [          PAGE_W-1:0] cmd_src_page,
    input  logic [          PAGE_W-1:0] cmd_dst_page,
    input  logic [         LINES_W-1:0] cmd_k_lines,
    input  logic [         LINES_W-1:0] cmd_v_lines,
    input  logic [                 1:0] cmd_head_dim,
    input  logic [                 1:0] cmd_page,
    output logic                        new_req_valid,
    input  logic                        new_req_ready,
    output logic [          ADDR_W-1:0] new_req_addr,
    output logic [         BEATS_W-1:0] new_req_beats,
    output logic [        CONTEXTS-1:0] new_req_cancel,
    input  logic                        new_rsp_valid,
    output logic                        new_rsp_ready,
    input  logic [          DATA_W-1:0] new_rsp_data,
    input  logic                        new_rsp_last,
    input  logic                        new_rsp_error,
    output logic                        copy_req_valid,
    input  logic                        copy_req_ready,
    output logic [          ADDR_W-1:0] copy_req_addr,
    output logic [         BEATS_W-1:0] copy_req_beats,
    output logic                        copy_req_cancel,
    input  logic                        copy_rsp_valid,
    output logic                        copy_rsp_ready,
    input  logic [          DATA_W-1:0] copy_rsp_data,
    input  logic                        copy_rsp_last,
    input  logic                        copy_rsp_error,
    input  logic                        copy_rsp_drop,
    output logic                        xlat_req_valid,
    input  logic                        xlat_req_ready,
    output logic [         BLOCK_W-1:0] xlat_req_block,
    output logic [           SEQ_W-1:0] xlat_req_seq,
    input  logic                        xlat_rsp_valid,
    input  logic [          PAGE_W-1:0] xlat_rsp_page,
    input  logic [                 1:0] xlat_rsp_format,
    input  logic [         EPOCH_W-1:0] xlat_rsp_epoch,
    input  logic                        xlat_rsp_invalid,
    input  logic                        xlat_rsp_bus_error,
    output logic                        xlat_release_valid,
    output logic [         EPOCH_W-1:0] xlat_release_epoch,
    input  logic [         EPOCH_W-1:0] xlat_epoch,
    output logic                        wa_aw_valid,
    input  logic                        wa_aw_ready,
    output logic [          ADDR_W-1:0] wa_aw_addr,
    output logic [         BEATS_W-1:0] wa_aw_beats,
    output logic                        wa_w_valid,
    input  logic                        wa_w_ready,
    output logic [          DATA_W-1:0] wa_w_data,
    output logic [          STRB_W-1:0] wa_w_strb,
    output logic                        wa_w_last,
    input  logic                        wa_b_valid,
    input  logic                        wa_b_error,
    output logic                        wc_aw_valid,
    input  logic                        wc_aw_ready,
    output logic [          ADDR_W-1:0] wc_aw_addr,
    output logic [         BEATS_W-1:0] wc_aw_beats,
    output logic                        wc_w_valid,
    input  logic                        wc_w_ready,
    output logic [          DATA_W-1:0] wc_w_data,
    output logic [          STRB_W-1:0] wc_w_strb,
    output logic                        wc_w_last,
    input  logic                        wc_b_valid,
    input  logic                        wc_b_error,
    output logic                        wc_aw_cancel,
    input  logic                        wc_aw_drop,
    input  logic                        fk_rd_enable,
    input  logic [           CTX_W-1:0] fk_rd_ctx,
    input  logic [    TILE_TOKEN_W-1:0] fk_rd_row,
    input  logic [         SLICE_W-1:0] fk_rd_slice,
    output logic [          DATA_W-1:0] fk_rd_data,
    output logic [        CONTEXTS-1:0] fk_ready,
    input  logic                        fv_rd_enable,
    input  logic [           CTX_W-1:0] fv_rd_ctx,
    input  logic [    TILE_TOKEN_W-1:0] fv_rd_row,
    input  logic [         SLICE_W-1:0] fv_rd_slice,
    output logic [          DATA_W-1:0] fv_rd_data,
    output logic [        CONTEXTS-1:0] fv_ready,
    output logic                        ev_valid,
    output logic [           JOB_W-1:0] ev_job,
    output logic [                 2:0] ev_kind,
    output logic [                 7:0] ev_status,
    output logic [                63:0] ev_data
);

  sk_cfg_if cfg_bus ();
  sk_ctx_if ctx_bus ();
  sk_cmd_if cmd_bus ();
  sk_rd_if new_bus ();
  sk_rd_if copy_bus ();
  sk_xlat_if xlat_bus ();
  sk_wr_if append_bus ();
  sk_wr_if copy_wr_bus ();
  sk_fwd_if fwd_k_bus ();
  sk_fwd_if fwd_v_bus ();
  sk_event_if ev_bus ();

  // Configuration
  always_comb begin
    cfg_bus.enable = 1'b1;
    cfg_bus.kv_base = kv_base;
    cfg_bus.frame_shift = frame_shift;
    cfg_bus.drain_request = '0;
    cfg_bus.abort_request = '0;
    cfg_bus.cring = '0;
    for (int q = 0; q < QUEUES; q++) begin
      cfg_bus.ring[q] = '0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      cfg_bus.slot[s] = '0;
      cfg_bus.slot_gen[s] = '0;
    end
  end

  // Contexts
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    sk_job_t job;

    always_comb begin
      job = '0;
      job.job = ctx_job[c*JOB_W+:JOB_W];
      job.qpos0 = ctx_qpos0[c*TOKEN_W+:TOKEN_W];
      job.new_rows = ctx_new_rows[c*5+:5];
      job.head_dim = sk_head_dim_e'(ctx_head_dim[c*2+:2]);
      job.page = sk_page_e'(ctx_page[c*2+:2]);
      job.fp8 = ctx_fp8[c];
      job.k_inv_scale = ctx_k_inv_scale[c*FP32_W+:FP32_W];
      job.v_inv_scale = ctx_v_inv_scale[c*FP32_W+:FP32_W];
      job.new_addr = ctx_new_addr[c*ADDR_W+:ADDR_W];
      job.seq_id = ctx_seq[c*SEQ_W+:SEQ_W];
      job.bt_addr = 64'h1000_0000;
    end

    assign ctx_bus.ctx[c].valid = ctx_valid[c];
    assign ctx_bus.ctx[c].q_ready = ctx_valid[c];
    assign ctx_bus.ctx[c].kill = ctx_kill[c];
    assign ctx_bus.ctx[c].job = job;
  end

  assign ctx_bus.release_valid = 1'b0;
  assign ctx_bus.release_ctx = '0;
  assign append_busy = ctx_bus.append_busy;

  // Commands
  assign cmd_bus.valid = cmd_valid;
  assign cmd_bus.job = cmd_job;
  assign cmd_bus.compress = cmd_compress;
  assign cmd_bus.src_page = cmd_src_page;
  assign cmd_bus.dst_page = cmd_dst_page;
  assign cmd_bus.k_lines = cmd_k_lines;
  assign cmd_bus.v_lines = cmd_v_lines;
  assign cmd_bus.head_dim = sk_head_dim_e'(cmd_head_dim);
  assign cmd_bus.page = sk_page_e'(cmd_page);
  assign cmd_ready = cmd_bus.ready;

  // Read clients
  assign new_req_valid = new_bus.req_valid;
  assign new_req_addr = new_bus.req_addr;
  assign new_req_beats = new_bus.req_beats;
  assign new_req_cancel = new_bus.req_cancel;
  assign new_bus.req_ready = new_req_ready;
  assign new_bus.rsp_valid = new_rsp_valid;
  assign new_bus.rsp_data = new_rsp_data;
  assign new_bus.rsp_last = new_rsp_last;
  assign new_bus.rsp_error = new_rsp_error;
  assign new_bus.rsp_drop = 1'b0;
  assign new_rsp_ready = new_bus.rsp_ready;

  assign copy_req_valid = copy_bus.req_valid;
  assign copy_req_addr = copy_bus.req_addr;
  assign copy_req_beats = copy_bus.req_beats;
  assign copy_req_cancel = copy_bus.req_cancel[0];
  assign copy_bus.req_ready = copy_req_ready;
  assign copy_bus.rsp_valid = copy_rsp_valid;
  assign copy_bus.rsp_data = copy_rsp_data;
  assign copy_bus.rsp_last = copy_rsp_last;
  assign copy_bus.rsp_error = copy_rsp_error;
  assign copy_bus.rsp_drop = copy_rsp_drop;
  assign copy_rsp_ready = copy_bus.rsp_ready;

  // Translation
  assign xlat_req_valid = xlat_bus.req_valid;
  assign xlat_req_block = xlat_bus.req_block;
  assign xlat_req_seq = xlat_bus.req_seq;
  assign xlat_bus.req_ready = xlat_req_ready;
  assign xlat_bus.rsp_valid = xlat_rsp_valid;
  assign xlat_bus.rsp_entry = '{
          v_lines: '0,
          k_lines: '0,
          page: xlat_rsp_page,
          rsvd: '0,
          format: sk_format_e'(xlat_rsp_format),
          valid: !xlat_rsp_invalid
      };
  assign xlat_bus.rsp_epoch = xlat_rsp_epoch;
  assign xlat_bus.rsp_invalid = xlat_rsp_invalid;
  assign xlat_bus.rsp_bus_error = xlat_rsp_bus_error;
  assign xlat_bus.epoch = xlat_epoch;
  assign xlat_release_valid = xlat_bus.release_valid;
  assign xlat_release_epoch = xlat_bus.release_epoch;

  // Write clients
  assign wa_aw_valid = append_bus.aw_valid;
  assign wa_aw_addr = append_bus.aw_addr;
  assign wa_aw_beats = append_bus.aw_beats;
  assign append_bus.aw_ready = wa_aw_ready;
  assign wa_w_valid = append_bus.w_valid;
  assign wa_w_data = append_bus.w_data;
  assign wa_w_strb = append_bus.w_strb;
  assign wa_w_last = append_bus.w_last;
  assign append_bus.w_ready = wa_w_ready;
  assign append_bus.b_valid = wa_b_valid;
  assign append_bus.b_error = wa_b_error;

  assign wc_aw_valid = copy_wr_bus.aw_valid;
  assign wc_aw_addr = copy_wr_bus.aw_addr;
  assign wc_aw_beats = copy_wr_bus.aw_beats;
  assign copy_wr_bus.aw_ready = wc_aw_ready;
  assign wc_w_valid = copy_wr_bus.w_valid;
  assign wc_w_data = copy_wr_bus.w_data;
  assign wc_w_strb = copy_wr_bus.w_strb;
  assign wc_w_last = copy_wr_bus.w_last;
  assign copy_wr_bus.w_ready = wc_w_ready;
  assign copy_wr_bus.b_valid = wc_b_valid;
  assign copy_wr_bus.b_error = wc_b_error;
  assign wc_aw_cancel = copy_wr_bus.aw_cancel;
  assign copy_wr_bus.aw_drop = wc_aw_drop;

  // The copy writer has no use for the offer report
  assign copy_wr_bus.aw_offer = 1'b0;

  // Forward buffer readers
  assign fwd_k_bus.rd_enable = fk_rd_enable;
  assign fwd_k_bus.rd_ctx = fk_rd_ctx;
  assign fwd_k_bus.rd_row = fk_rd_row;
  assign fwd_k_bus.rd_slice = fk_rd_slice;
  assign fk_rd_data = fwd_k_bus.rd_data;
  assign fk_ready = fwd_k_bus.ready;

  assign fwd_v_bus.rd_enable = fv_rd_enable;
  assign fwd_v_bus.rd_ctx = fv_rd_ctx;
  assign fwd_v_bus.rd_row = fv_rd_row;
  assign fwd_v_bus.rd_slice = fv_rd_slice;
  assign fv_rd_data = fwd_v_bus.rd_data;
  assign fv_ready = fwd_v_bus.ready;

  // Events
  assign ev_valid = ev_bus.valid;
  assign ev_job = ev_bus.job;
  assign ev_kind = ev_bus.kind;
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

  sk_append_copy #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_dut (
      .clk      (clk),
      .rst_n    (dut_rst_n),
      .cfg      (cfg_bus),
      .ctx      (ctx_bus),
      .cmd      (cmd_bus),
      .new_rd   (new_bus),
      .copy_rd  (copy_bus),
      .xlat     (xlat_bus),
      .wr_append(append_bus),
      .wr_copy  (copy_wr_bus),
      .fwd_k    (fwd_k_bus),
      .fwd_v    (fwd_v_bus),
      .ev       (ev_bus)
  );

endmodule
