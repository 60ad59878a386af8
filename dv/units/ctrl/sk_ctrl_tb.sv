// Register bank and queue manager testbench top

module sk_ctrl_tb
  import sk_pkg::*;
#(
    parameter int LANES = 512,
    parameter int MAX_HEAD_DIM = 256,
    parameter int MAX_BURSTS = 8,
    parameter int BTC_ENTRIES = 256
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 apb_psel,
    input  logic                                 apb_penable,
    input  logic                                 apb_pwrite,
    input  logic     [APB_ADDR_W-1:0]            apb_paddr,
    input  logic     [APB_DATA_W-1:0]            apb_pwdata,
    input  logic     [           3:0]            apb_pstrb,
    input  logic     [           2:0]            apb_pprot,
    output logic     [APB_DATA_W-1:0]            apb_prdata,
    output logic                                 apb_pready,
    output logic                                 apb_pslverr,
    output logic                                 irq,
    input  logic     [           1:0]            stat_read_beat,
    input  logic                                 stat_write_beat,
    input  logic                                 stat_btc_hit,
    input  logic                                 stat_btc_miss,
    input  logic                                 stat_fence_done,
    input  logic     [          31:0]            stat_fence_cycles,
    input  logic                                 stat_read_idle,
    input  logic                                 stat_write_idle,
    output sk_slot_t [     SLOTS-1:0]            cfg_slot,
    output logic     [     SLOTS-1:0][GEN_W-1:0] cfg_slot_gen,
    output logic     [    ADDR_W-1:0]            cfg_kv_base,
    output logic     [           5:0]            cfg_frame_shift,
    output logic                                 desc_req_valid,
    input  logic                                 desc_req_ready,
    output logic     [    ADDR_W-1:0]            desc_req_addr,
    output logic     [   BEATS_W-1:0]            desc_req_beats,
    input  logic                                 desc_rsp_valid,
    output logic                                 desc_rsp_ready,
    input  logic     [    DATA_W-1:0]            desc_rsp_data,
    input  logic                                 desc_rsp_last,
    input  logic                                 desc_rsp_error,
    output logic                                 dispatch_valid,
    input  logic                                 dispatch_ready,
    output logic     [     CTX_W-1:0]            dispatch_ctx,
    output sk_job_t                              dispatch_job,
    input  logic     [  CONTEXTS-1:0]            dispatch_free,
    output logic     [  CONTEXTS-1:0]            dispatch_kill,
    output logic     [      JOBS-1:0]            dispatch_job_kill,
    output logic                                 cmd_valid,
    input  logic                                 cmd_ready,
    output logic     [     JOB_W-1:0]            cmd_job,
    output logic                                 cmd_compress,
    output logic     [    PAGE_W-1:0]            cmd_src_page,
    output logic     [    PAGE_W-1:0]            cmd_dst_page,
    output logic     [   LINES_W-1:0]            cmd_k_lines,
    output logic     [   LINES_W-1:0]            cmd_v_lines,
    output logic     [           1:0]            cmd_head_dim,
    output logic     [           1:0]            cmd_page,
    output logic                                 inval_req_valid,
    input  logic                                 inval_req_ready,
    output logic                                 inval_req_all,
    output logic     [     SEQ_W-1:0]            inval_req_seq,
    output logic     [     JOB_W-1:0]            inval_req_job,
    input  logic                                 inval_done_valid,
    input  logic     [     JOB_W-1:0]            inval_done_job,
    input  logic     [           5:0]            ev_valid,
    input  logic     [           5:0][JOB_W-1:0] ev_job,
    input  logic     [           5:0][      2:0] ev_kind,
    input  logic     [           5:0][      7:0] ev_status,
    input  logic     [           5:0][     63:0] ev_data,
    output logic                                 rec_aw_valid,
    input  logic                                 rec_aw_ready,
    output logic     [    ADDR_W-1:0]            rec_aw_addr,
    output logic     [   BEATS_W-1:0]            rec_aw_beats,
    output logic                                 rec_w_valid,
    input  logic                                 rec_w_ready,
    output logic     [    DATA_W-1:0]            rec_w_data,
    output logic     [    STRB_W-1:0]            rec_w_strb,
    output logic                                 rec_w_last,
    input  logic                                 rec_b_valid,
    input  logic                                 rec_b_error
);

  sk_cfg_if cfg ();
  sk_stat_if stat ();
  sk_rd_if desc_rd ();
  sk_dispatch_if dispatch ();
  sk_cmd_if cmd ();
  sk_inval_if inval ();
  sk_event_if ev[6] ();
  sk_wr_if record_wr ();

  sk_regs #(
      .LANES       (LANES),
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .MAX_BURSTS  (MAX_BURSTS),
      .BTC_ENTRIES (BTC_ENTRIES)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .cfg        (cfg),
      .stat       (stat),
      .irq        (irq)
  );

  sk_queue_mgr #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_queue_mgr (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .stat       (stat),
      .desc_rd    (desc_rd),
      .dispatch   (dispatch),
      .cmd        (cmd),
      .inval      (inval),
      .ev_fetch   (ev[0]),
      .ev_decoder0(ev[1]),
      .ev_decoder1(ev[2]),
      .ev_append  (ev[3]),
      .ev_finalize(ev[4]),
      .ev_store   (ev[5]),
      .record_wr  (record_wr)
  );

  // Status from units outside this testbench
  assign stat.read_beat = stat_read_beat;
  assign stat.write_beat = stat_write_beat;
  assign stat.btc_hit = stat_btc_hit;
  assign stat.btc_miss = stat_btc_miss;
  assign stat.fence_done = stat_fence_done;
  assign stat.fence_cycles = stat_fence_cycles;
  assign stat.read_idle = stat_read_idle;
  assign stat.write_idle = stat_write_idle;

  // Configuration seen by the core
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      cfg_slot[s] = cfg.slot[s];
      cfg_slot_gen[s] = cfg.slot_gen[s];
    end
  end
  assign cfg_kv_base = cfg.kv_base;
  assign cfg_frame_shift = cfg.frame_shift;

  // Descriptor reads
  assign desc_req_valid = desc_rd.req_valid;
  assign desc_rd.req_ready = desc_req_ready;
  assign desc_req_addr = desc_rd.req_addr;
  assign desc_req_beats = desc_rd.req_beats;
  assign desc_rd.rsp_valid = desc_rsp_valid;
  assign desc_rsp_ready = desc_rd.rsp_ready;
  assign desc_rd.rsp_data = desc_rsp_data;
  assign desc_rd.rsp_last = desc_rsp_last;
  assign desc_rd.rsp_error = desc_rsp_error;
  assign desc_rd.rsp_drop = 1'b0;

  // Attention dispatch
  assign dispatch_valid = dispatch.valid;
  assign dispatch.ready = dispatch_ready;
  assign dispatch_ctx = dispatch.ctx;
  assign dispatch_job = dispatch.job;
  assign dispatch.free = dispatch_free;
  assign dispatch_kill = dispatch.kill;
  assign dispatch_job_kill = dispatch.job_kill;

  // Copy and compress
  assign cmd_valid = cmd.valid;
  assign cmd.ready = cmd_ready;
  assign cmd_job = cmd.job;
  assign cmd_compress = cmd.compress;
  assign cmd_src_page = cmd.src_page;
  assign cmd_dst_page = cmd.dst_page;
  assign cmd_k_lines = cmd.k_lines;
  assign cmd_v_lines = cmd.v_lines;
  assign cmd_head_dim = cmd.head_dim;
  assign cmd_page = cmd.page;

  // Invalidations
  assign inval_req_valid = inval.req_valid;
  assign inval.req_ready = inval_req_ready;
  assign inval_req_all = inval.req_all;
  assign inval_req_seq = inval.req_seq;
  assign inval_req_job = inval.req_job;
  assign inval.done_valid = inval_done_valid;
  assign inval.done_job = inval_done_job;

  // Job events
  for (genvar source = 0; source < 6; source++) begin : g_event
    assign ev[source].valid = ev_valid[source];
    assign ev[source].job = ev_job[source];
    assign ev[source].kind = sk_event_e'(ev_kind[source]);
    assign ev[source].status = sk_status_e'(ev_status[source]);
    assign ev[source].data = ev_data[source];
  end

  // Completion records
  assign rec_aw_valid = record_wr.aw_valid;
  assign record_wr.aw_ready = rec_aw_ready;
  assign rec_aw_addr = record_wr.aw_addr;
  assign rec_aw_beats = record_wr.aw_beats;
  assign rec_w_valid = record_wr.w_valid;
  assign record_wr.w_ready = rec_w_ready;
  assign rec_w_data = record_wr.w_data;
  assign rec_w_strb = record_wr.w_strb;
  assign rec_w_last = record_wr.w_last;
  assign record_wr.b_valid = rec_b_valid;
  assign record_wr.b_error = rec_b_error;

endmodule
