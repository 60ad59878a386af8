// Append engine checker binds for quantization, write data, copy and compress

bind sk_append_copy_quant sk_append_copy_quant_chk u_quant_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .out_valid (out_valid),
    .lane_valid(lane_valid)
);

bind sk_append_copy_wdata sk_append_copy_wdata_chk #(
    .DATA_DEPTH(DataDepth)
) u_wdata_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .fp8           (fp8),
    .burst_push    (burst_push),
    .burst_in_ready(burst_in_ready),
    .push          (push),
    .data_in_ready (data_in_ready),
    .half_valid    (half_valid),
    .inflight      (inflight),
    .inflight_end  (inflight_end),
    .reserved      (reserved),
    .data_count    (data_count)
);

bind sk_append_copy_rows sk_append_copy_rows_chk #(
    .COUNT_WIDTH(BurstCountWidth)
) u_rows_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .aw_offer   (aw_offer),
    .offer_epoch(slot_epoch[segment_slot]),
    .epoch      (xlat.epoch),
    .split      (split),
    .aside      (aside),
    .b_valid    (wr_append.b_valid),
    .b_writes   (slot_writes[b_slot][b_take_index])
);

bind sk_append_copy_read sk_append_copy_read_chk #(
    .BUFFER_DEPTH(BufferDepth)
) u_read_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (copy_rd.req_valid),
    .req_beats    (copy_rd.req_beats),
    .rsp_valid    (copy_rd.rsp_valid),
    .rsp_ready    (copy_rd.rsp_ready),
    .data_in_ready(data_in_ready),
    .reserved     (reserved),
    .read_out     (read_out),
    .data_count   (data_count)
);

bind sk_append_copy_write sk_append_copy_write_chk #(
    .BUFFER_DEPTH(BufferDepth),
    .BURST_CAP   (BurstCap),
    .BURST_DEPTH (BurstDepth)
) u_write_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pass_start     (pass_start),
    .pass_addr      (pass_addr),
    .pass_limit     (pass_limit),
    .pass_busy      (pass_busy),
    .pass_lines     (pass_lines),
    .pass_overflow  (pass_overflow),
    .push           (push),
    .data_in_ready  (data_in_ready),
    .data_count     (data_count),
    .unclaimed      (unclaimed),
    .bursts_open    (bursts_open),
    .aw_offer       (aw_offer),
    .offer_addr     (addr),
    .offer_beats    (burst_beats),
    .aw_valid       (wr_copy.aw_valid),
    .aw_ready       (wr_copy.aw_ready),
    .length_in_ready(length_in_ready)
);

bind sk_append_copy_copy sk_append_copy_copy_chk u_copy_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .command_accept   (accept),
    .read_idle        (read_idle),
    .write_idle       (write_idle && !wr_copy.w_valid),
    .write_buffered   (u_write.data_count != '0 || u_write.length_count != '0),
    .encode           (encode),
    .write_take       (write_valid && write_ready),
    .write_last       (write_last),
    .write_lines      (write_lines),
    .encoder_out_lines(encoder_out_lines),
    .encoder_start    (move_start && encode),
    .encoder_out_valid(encoder_out_valid),
    .compress         (compress),
    .fallback         (fallback),
    .raw_lines        (raw_lines),
    .report_load      (state == COPY_REPORT && (!ev_valid || ev_taken) && !failed),
    .stream_k_lines   (stream_lines[0]),
    .stream_v_lines   (stream_lines[1]),
    .ev_valid         (ev_valid),
    .ev_format        (ev_data[1:0])
);
