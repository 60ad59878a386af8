// Finalize checker binds

bind sk_finalize sk_finalize_chk u_finalize_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .done_valid   (done.valid),
    .done_ready   (done.ready),
    .done_ctx     (done.ctx),
    .release_valid(ctx.release_valid),
    .release_ctx  (ctx.release_ctx),
    .ev_valid     (ev.valid),
    .ev_kind      (ev.kind),
    .norm_take    (norm_take),
    .killed_take  (killed_take),
    .norm_release (norm_release)
);

bind sk_finalize_rows sk_finalize_rows_chk u_finalize_rows_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .data_valid  (data_valid),
    .recip_valid (recip_valid),
    .log2_valid  (log2_valid),
    .m_valid     (m_valid),
    .scale_valid (scale_valid),
    .lse_valid   (lse_valid),
    .result_valid(result_valid),
    .job_valid   (job_valid),
    .ml_rd_enable(ml.rd_enable)
);

bind sk_finalize_norm sk_finalize_norm_chk u_finalize_norm_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .free         (free),
    .allocated    (allocated),
    .drained      (drained),
    .hold_load    (pack_valid && pack_tag.pair == PAIR_W'(PAIRS_PER_BEAT - 1)),
    .hold_active  (hold_active),
    .lse_write    (lse_write),
    .issue        (issue),
    .o_rd_enable  (o.rd_enable),
    .release_valid(release_valid),
    .data_valid   (data_valid)
);

bind sk_finalize_out sk_finalize_out_chk #(
    .FILL_WIDTH(FillWidth)
) u_finalize_out_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .filled_valid  (filled_valid),
    .filled_beats  (filled_beats),
    .unclaimed     (unclaimed),
    .aw_valid      (wr.aw_valid),
    .aw_ready      (wr.aw_ready),
    .aw_addr       (wr.aw_addr),
    .aw_beats      (wr.aw_beats),
    .w_valid       (wr.w_valid),
    .w_ready       (wr.w_ready),
    .w_data        (wr.w_data),
    .w_strb        (wr.w_strb),
    .w_last        (wr.w_last),
    .b_valid       (wr.b_valid),
    .aw_offer      (wr.aw_offer),
    .aw_drop       (wr.aw_drop),
    .discard       (discard),
    .hand_off      (hand_off),
    .hand_off_job  (head.job),
    .held          (held),
    .held_job      (held_job),
    .dropped_open  (dropped_open),
    .read_pending  (read_pending),
    .out_in_ready  (out_in_ready),
    .error_in_ready(error_in_ready),
    .retire        (retire),
    .retire_last   (response.job_last),
    .event_valid   (event_valid)
);

bind sk_finalize_arb sk_finalize_arb_chk u_finalize_arb_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .client_aw_valid(aw_valid),
    .client_aw_ready(aw_ready),
    .client_aw      ({aw_request[3], aw_request[2], aw_request[1], aw_request[0]}),
    .client_w_valid (w_valid),
    .client_w_ready (w_ready),
    .client_w       ({w_beat[3], w_beat[2], w_beat[1], w_beat[0]}),
    .client_b_valid (b_valid),
    .aw_accept      (aw_accept),
    .accept_client  (grant_index),
    .accept_beats   (held[grant_index].beats),
    .client_cancel  (cancel),
    .client_drop    (drop),
    .awid           (axi_w.awid),
    .awaddr         (axi_w.awaddr),
    .awlen          (axi_w.awlen),
    .awsize         (axi_w.awsize),
    .awburst        (axi_w.awburst),
    .awlock         (axi_w.awlock),
    .awcache        (axi_w.awcache),
    .awprot         (axi_w.awprot),
    .awvalid        (axi_w.awvalid),
    .awready        (axi_w.awready),
    .wdata          (axi_w.wdata),
    .wstrb          (axi_w.wstrb),
    .wlast          (axi_w.wlast),
    .wvalid         (axi_w.wvalid),
    .wready         (axi_w.wready),
    .bid            (axi_w.bid),
    .bvalid         (axi_w.bvalid),
    .bready         (axi_w.bready)
);
