// Score array, softmax and value array checker binds

bind sk_score_array sk_score_array_chk #(
    .GROUP_WIDTH(GroupWidth),
    .SLICE_WIDTH(SliceWidth),
    .DRAIN_DELAY(DrainDelay)
) u_score_array_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .k_valid           (k.valid),
    .k_ready           (k.ready),
    .k_data            (k.data),
    .k_tag             (k.tag),
    .k_job_end         (k.job_end),
    .score_valid       (score.valid),
    .score_token       (score.token),
    .score_job_end     (score.job_end),
    .score_tile_start  (score.tile_start),
    .score_tile_release(score.tile_release),
    .issue_valid       (issue_valid),
    .slice_start       (slice_start),
    .tile_start        (tile_start),
    .group             (group),
    .slice             (slice),
    .shadow_group      (shadow_group),
    .shadow_slice      (shadow_slice),
    .push_valid        (push_valid),
    .job_end_take      (job_end_take),
    .stepping          (stepping),
    .sum_valid         (sum_valid),
    .acc_write         (acc_write)
);

bind sk_score_drain sk_score_drain_chk #(
    .CREDIT_WIDTH(CreditWidth),
    .CREDITS     (Credits)
) u_score_drain_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .push_valid    (push_valid),
    .push_ready    (push_ready),
    .credits       (credits),
    .pending_starts(pending_starts),
    .start         (start),
    .busy          (busy)
);

bind sk_tile_fill sk_tile_fill_chk #(
    .COUNT_WIDTH(CountWidth)
) u_tile_fill_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .elem_valid    (elem_valid),
    .elem_ready    (elem_ready),
    .elem_job_end  (elem_job_end),
    .tile_open     (tile_open),
    .tile_done     (tile_done),
    .in_tile       (in_tile),
    .write_enable  (write_enable),
    .write_buffer  (write_buffer),
    .busy          (busy),
    .complete      (complete),
    .written_0     (written[0]),
    .written_1     (written[1]),
    .tile_last_beat(tile_last_beat),
    .release_valid (release_valid),
    .release_buffer(release_buffer)
);

bind sk_softmax sk_softmax_chk #(
    .PROW_DEPTH (ProwDepth),
    .COUNT_WIDTH(ProwCountWidth)
) u_softmax_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .score_valid       (score.valid),
    .score_job_end     (score.job_end),
    .score_tile_start  (score.tile_start),
    .score_tile_release(score.tile_release),
    .prow_valid        (prow.valid),
    .prow_ready        (prow.ready),
    .prow_ctx          (prow.ctx),
    .prow_row          (prow.row),
    .prow_p            (prow.p),
    .prow_alpha        (prow.alpha),
    .prow_o_zero       (prow.o_zero),
    .prow_job_end      (prow.job_end),
    .reserved          (reserved)
);

bind sk_softmax_arrive sk_softmax_arrive_chk u_softmax_arrive_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .data_beat  (data_beat),
    .first_beat (first_beat),
    .score_token(score_token)
);

bind sk_softmax_exp sk_softmax_exp_chk u_softmax_exp_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .p_valid         (p_valid),
    .p_job_end       (p_info.job_end),
    .round_valid     (round_valid[0]),
    .alpha_valid     (alpha_valid),
    .alpha_flag_valid(alpha_flag_valid)
);

bind sk_softmax_row sk_softmax_row_chk u_softmax_row_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .mul_valid        (mul_valid),
    .update           (record_mul.update),
    .first            (record_mul.first),
    .ml_rd_m          (ml_rd_m),
    .ml_rd_contributed(ml_rd_contributed)
);

bind sk_value_array sk_value_array_chk #(
    .GROUP_WIDTH(GroupWidth)
) u_value_array_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .v_valid     (v.valid),
    .v_ready     (v.ready),
    .v_data      (v.data),
    .v_tag       (v.tag),
    .v_job_end   (v.job_end),
    .done_valid  (done.valid),
    .done_ready  (done.ready),
    .done_ctx    (done.ctx),
    .o_rd_enable (o.rd_enable),
    .o_rd_ctx    (o.rd_ctx),
    .o_rd_bank   (o.rd_addr[0]),
    .o_wr_enable (o.wr_enable),
    .o_wr_ctx    (o.wr_ctx),
    .o_wr_bank   (o.wr_addr[0]),
    .group_start (group_start),
    .tile_start  (tile_start),
    .end_issue   (end_issue),
    .dropping    (drop_rows || drop_tile),
    .tile_killed (ctx.ctx[item_ctx].kill),
    .tile_ctx    (active ? cur_ctx : item_ctx),
    .group       (group),
    .shadow_ctx  (shadow_ctx),
    .shadow_group(shadow_group)
);

bind sk_value_mac sk_value_mac_chk u_value_mac_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .sum_expected   (stage_valid[SumAt] && !stage_tag[SumAt].job_end),
    .sum_valid      (sum_valid[0][0]),
    .update_expected(stage_valid[LastStage] && !stage_tag[LastStage].job_end),
    .update_valid   (new_valid[0][0])
);
