// Register bank and queue manager checker binds

bind sk_regs sk_regs_chk u_regs_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .apb_psel     (apb_psel),
    .apb_penable  (apb_penable),
    .apb_pwrite   (apb_pwrite),
    .apb_paddr    (apb_paddr),
    .apb_pready   (apb_pready),
    .apb_pslverr  (apb_pslverr),
    .apb_prdata   (apb_prdata),
    .drain_request(drain_request),
    .abort_request(abort_request),
    .slot_gen     (cfg.slot_gen),
    .irq_status   (irq_status),
    .irq_enable   (irq_enable),
    .irq          (irq)
);

bind sk_queue_mgr sk_queue_mgr_chk u_queue_mgr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .desc_req_valid  (desc_rd.req_valid),
    .desc_req_ready  (desc_rd.req_ready),
    .desc_req_addr   (desc_rd.req_addr),
    .desc_req_beats  (desc_rd.req_beats),
    .desc_rsp_valid  (desc_rd.rsp_valid),
    .desc_rsp_last   (desc_rd.rsp_last),
    .dispatch_valid  (dispatch.valid),
    .dispatch_ready  (dispatch.ready),
    .dispatch_ctx    (dispatch.ctx),
    .dispatch_job    (dispatch.job),
    .cmd_valid       (cmd.valid),
    .cmd_ready       (cmd.ready),
    .cmd_job         (cmd.job),
    .inval_req_valid (inval.req_valid),
    .inval_req_ready (inval.req_ready),
    .inval_req_job   (inval.req_job),
    .inval_done_valid(inval.done_valid),
    .inval_done_job  (inval.done_job),
    .aw_valid        (record_wr.aw_valid),
    .aw_ready        (record_wr.aw_ready),
    .aw_addr         (record_wr.aw_addr),
    .aw_beats        (record_wr.aw_beats),
    .w_valid         (record_wr.w_valid),
    .w_ready         (record_wr.w_ready),
    .w_data          (record_wr.w_data),
    .w_strb          (record_wr.w_strb),
    .w_last          (record_wr.w_last),
    .event_valid     (event_valid),
    .event_job       (event_job),
    .in_use          (in_use),
    .idle            (stat.idle)
);

bind sk_queue_ring sk_queue_ring_chk u_ring_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .enable       (enable),
    .fetch_request(fetch_request),
    .fetch_issue  (fetch_issue),
    .load_valid   (load_valid),
    .ahead_ready  (ahead_ready),
    .ahead_count  (ahead_count),
    .ahead        (ahead),
    .head_valid   (head_valid),
    .offer        (offer),
    .grant        (grant),
    .announced    (announced),
    .abort_walk   (abort_walk),
    .abort_tail   (abort_tail),
    .tail         (tail),
    .read_index   (read_index),
    .head_index   (head_index),
    .ring_head    (ring_head),
    .read_pointer (read_pointer),
    .index_mask   (index_mask)
);

bind sk_queue_dispatch sk_queue_dispatch_chk u_dispatch_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .offer         (offer),
    .grant         (grant),
    .alloc_valid   (alloc_valid),
    .free_valid    (free_valid),
    .dispatch_valid(dispatch.valid),
    .dispatch_ctx  (dispatch.ctx),
    .ctx_reserved  (ctx_reserved)
);

bind sk_queue_table sk_queue_table_chk u_table_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .alloc_valid       (alloc_valid),
    .alloc_entry       (alloc_entry),
    .record_start      (record_start),
    .record_start_entry(record_start_entry),
    .record_done       (record_done),
    .record_done_entry (record_done_entry),
    .in_use            (in_use),
    .complete          (complete),
    .writing           (writing),
    .kind              (kind),
    .ctx               (ctx),
    .ctx_held          (ctx_held),
    .result            (result),
    .kill              (kill)
);

bind sk_queue_record sk_queue_record_chk u_record_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .record_start  (record_start),
    .ring_full     (ring_full),
    .b_valid       (record_wr.b_valid),
    .b_error       (record_wr.b_error),
    .order_valid   (order_valid),
    .job_failed    (job_failed),
    .fail_status   (fail_status),
    .lost_status   (lost_status),
    .issue_tail    (issue_tail),
    .cring_tail    (cring_tail),
    .index_mask    (index_mask),
    .record_waiting(|complete)
);
