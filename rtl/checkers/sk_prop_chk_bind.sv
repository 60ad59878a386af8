// Proven property checker binds

bind sk_fifo sk_fifo_prop_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_prop_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .track_select(1'b0),
    .in_valid    (in_valid),
    .in_ready    (in_ready),
    .in_data     (in_data),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .out_data    (out_data),
    .count       (count)
);

bind sk_fifo_ram sk_fifo_prop_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_prop_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .track_select(1'b0),
    .in_valid    (in_valid),
    .in_ready    (in_ready),
    .in_data     (in_data),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .out_data    (out_data),
    .count       (count)
);

bind sk_comp_word_fifo sk_comp_word_fifo_prop_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .VIEW (VIEW)
) u_word_fifo_prop_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .track_select(1'b0),
    .in_valid    (in_valid),
    .in_ready    (in_ready),
    .in_data     (in_data),
    .view        (view),
    .count       (count),
    .pop         (pop)
);

bind sk_rr_arb sk_arb_prop_chk #(
    .N       (N),
    .MAX_WAIT(N - 1)
) u_arb_prop_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index)
);

bind sk_wrr_arb sk_arb_prop_chk #(
    .N       (N),
    .MAX_WAIT((N - 1) * ((1 << WEIGHT_WIDTH) - 1))
) u_arb_prop_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index)
);

bind sk_bt_walker_fence sk_bt_walker_fence_prop_chk u_fence_prop_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (inval.req_valid),
    .req_ready    (inval.req_ready),
    .done_valid   (inval.done_valid),
    .handed_over  (handed_over),
    .release_valid(release_valid),
    .release_epoch(release_epoch),
    .epoch        (epoch),
    .apply        (apply),
    .in_use       (in_use)
);

bind sk_kv_fetch_rob sk_kv_fetch_rob_prop_chk #(
    .MAX_BURSTS(MAX_BURSTS)
) u_rob_prop_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .push_valid    (push_valid),
    .push_ready    (push_ready),
    .push_job_end  (push_item.job_end),
    .push_beats    (push_item.beats),
    .region_free   (region_free),
    .region        (region),
    .r_valid       (r_valid),
    .r_region      (r_region),
    .used_regions  (used_regions),
    .drain_region  (drain_region),
    .region_done   (region_done),
    .drain_read    (drain_read),
    .drain_skip    (drain_skip),
    .region_beats  (region_beats),
    .region_arrived(region_arrived),
    .region_flight (region_flight)
);

bind sk_queue_table sk_queue_table_prop_chk u_table_prop_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .alloc_valid       (alloc_valid),
    .alloc_entry       (alloc_entry),
    .alloc_kind        (alloc.kind),
    .alloc_append      (alloc.append),
    .event_valid       (event_valid),
    .event_job         (event_job),
    .event_kind        (event_kind),
    .inval_done_valid  (inval_done_valid),
    .inval_done_job    (inval_done_job),
    .record_start      (record_start),
    .record_start_entry(record_start_entry),
    .record_done       (record_done),
    .record_done_entry (record_done_entry),
    .free_valid        (free_valid),
    .free_entry        (free_entry),
    .in_use            (in_use),
    .complete          (complete)
);

bind sk_score_drain sk_score_drain_prop_chk #(
    .CREDITS      (Credits),
    .CREDIT_WIDTH (CreditWidth),
    .COMMAND_DEPTH(CommandDepth)
) u_drain_prop_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .push_valid     (push_valid),
    .push_ready     (push_ready),
    .push_job_end   (push_job_end),
    .push_tile_start(push_tile_start),
    .start_group    (start_group),
    .head_tile_start(head.tile_start),
    .credits        (credits),
    .pending_starts (pending_starts),
    .overwrite_ok   (overwrite_ok),
    .tile_release   (score_tile_release)
);
