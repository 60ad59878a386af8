// Compressed plane codec checker binds

bind sk_comp_decoder sk_comp_decoder_chk #(
    .LANES           (Lanes),
    .BEAT_COUNT_WIDTH(BeatCountWidth),
    .POP_WIDTH       (PopWidth),
    .STEPS_WIDTH     (StepsWidth),
    .LEVEL_WIDTH     (LevelWidth)
) u_comp_decoder_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (start),
    .start_steps    (start_steps),
    .plane_in_ready (plane_in_ready),
    .in_valid       (in_valid),
    .in_ready       (in_ready),
    .in_data        (in_data),
    .out_valid      (out_valid),
    .out_ready      (out_ready),
    .out_data       (out_data),
    .out_last       (out_last),
    .error          (error),
    .beat_count     (beat_count),
    .beat_pop       (beat_pop),
    .route_active   (route_active),
    .decode_valid   (decode_valid),
    .decode_last    (decode_last),
    .pair_fire      (pair_fire),
    .load_fire      (load_fire),
    .decode_fire    (decode_fire),
    .stage_valid    (stage_valid),
    .stage_ready    (stage_ready),
    .lane_pending   (lane_pending),
    .lane_level     (lane_level),
    .first_escape   (g_lane[0].u_lane.escape),
    .first_parameter(g_lane[0].u_lane.parameter_k),
    .first_halve    (g_lane[0].u_lane.u_sums.full)
);

bind sk_comp_word_fifo sk_comp_word_fifo_chk #(
    .DEPTH      (DEPTH),
    .COUNT_WIDTH(CountWidth),
    .POP_WIDTH  (PopWidth)
) u_comp_word_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .count(count),
    .pop  (pop)
);

bind sk_compress_encoder sk_compress_encoder_chk #(
    .LANES            (Lanes),
    .STEPS_WIDTH      (StepsWidth),
    .LEVEL_WIDTH      (LevelWidth),
    .PLANE_COUNT_WIDTH(PlaneCountWidth)
) u_compress_encoder_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .start            (start),
    .start_steps      (start_steps),
    .front_in_ready   (front_in_ready),
    .emit_in_ready    (emit_in_ready),
    .front_plane_count(front_plane_count),
    .emit_plane_count (emit_plane_count),
    .in_valid         (in_valid),
    .in_ready         (in_ready),
    .in_data          (in_data),
    .out_valid        (out_valid),
    .out_ready        (out_ready),
    .out_data         (out_data),
    .out_last         (out_last),
    .out_lines        (out_lines),
    .accept           (accept),
    .front_plane_valid(front_plane_valid),
    .length_push      (length_push),
    .length_in_ready  (length_in_ready),
    .length_pop       (length_pop),
    .length_valid     (length_valid),
    .emit_pop         (emit_pop),
    .exhausted        (exhausted),
    .lane_pop         (lane_pop),
    .head_valid       (head_valid),
    .head_last        (head_last),
    .level            (level)
);

bind sk_compress_lane sk_compress_lane_chk u_compress_lane_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .push         (push),
    .word_in_ready(word_in_ready),
    .pop          (pop),
    .head_valid   (head_valid),
    .packed_count (packed_count),
    .pack_step    (pack_step),
    .pack_flush   (pack_flush),
    .length       (length)
);

bind sk_compress_pack sk_compress_pack_chk #(
    .OUT_DEPTH  (OutDepth),
    .COUNT_WIDTH(OutCountWidth),
    .HELD_WIDTH (HeldWidth)
) u_compress_pack_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .go            (go),
    .push_count    (push_count),
    .out_count     (out_count),
    .held_count    (held_count),
    .appended_count(appended_count),
    .group_valid   (group_valid)
);
