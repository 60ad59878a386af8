// Walker and fetch checker binds

bind sk_bt_walker sk_bt_walker_chk #(
    .USE_COUNT_W(sk_bt_walker_pkg::USE_COUNT_W),
    .SETS       (Sets)
) u_bt_walker_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .req_valid       ({xlat_append.req_valid, xlat_fetch.req_valid}),
    .req_ready       ({xlat_append.req_ready, xlat_fetch.req_ready}),
    .rsp_valid       ({xlat_append.rsp_valid, xlat_fetch.rsp_valid}),
    .rsp_invalid     ({xlat_append.rsp_invalid, xlat_fetch.rsp_invalid}),
    .rsp_bus_error   ({xlat_append.rsp_bus_error, xlat_fetch.rsp_bus_error}),
    .request_take    (request_take),
    .request_space   (request_space),
    .inval_req_valid (inval.req_valid),
    .inval_req_ready (inval.req_ready),
    .inval_done_valid(inval.done_valid),
    .line_req_valid  (line_rd.req_valid),
    .line_req_ready  (line_rd.req_ready),
    .line_req_addr   (line_rd.req_addr),
    .line_req_beats  (line_rd.req_beats),
    .line_rsp_valid  (line_rd.rsp_valid),
    .line_rsp_ready  (line_rd.rsp_ready),
    .line_rsp_last   (line_rd.rsp_last),
    .commit_valid    (commit_valid),
    .order_valid     (u_walks.order_valid),
    .miss_valid      (u_walks.miss_valid),
    .miss_merge      (u_walks.merge),
    .free_walks      (free_walks),
    .stage_valid     (l1_valid),
    .way_match       (way_match),
    .install         (install),
    .install_set     (l1_set),
    .install_way     (install_way),
    .install_tag     (l1_tag),
    .way_valid       (way_valid),
    .way_seq         (way_seq),
    .apply           (apply),
    .waiting         (u_fence.waiting),
    .epoch           (epoch),
    .in_use          (u_fence.in_use),
    .added           ('{u_fence.g_count[0].added, u_fence.g_count[1].added}),
    .removed         ('{u_fence.g_count[0].removed, u_fence.g_count[1].removed}),
    .lookup_hit      (l1_lookup_valid && hit),
    .rewalk          (|rewalk),
    .commit_stale    (commit_stale),
    .fill_busy       (|fill_pending)
);

bind sk_bt_walker sk_bt_walker_prop_chk #(
    .SETS(Sets)
) u_bt_walker_prop_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .apply          (apply),
    .apply_all      (apply_all),
    .apply_seq      (apply_seq),
    .read_taken     (line_rd.req_valid && line_rd.req_ready),
    .read_seq       (u_walks.key[u_walks.request_walk].seq),
    .commit_valid   (commit_valid),
    .commit_answered(answered[CLIENT_FETCH] != '0 || answered[CLIENT_APPEND] != '0),
    .fill_load      (fill_load),
    .fill_seq       (fill_key.seq),
    .fill_take      (fill_take),
    .install        (install),
    .install_set    (l1_set),
    .install_way    (install_way),
    .install_seq    (l1_lookup.seq),
    .install_word   (install_word),
    .lookup_hit     (l1_lookup_valid && hit),
    .lookup_set     (l1_set),
    .lookup_tag     (l1_tag),
    .way_match      (way_match),
    .hit_data       (hit_data)
);

bind sk_kv_fetch sk_kv_fetch_chk #(
    .MAX_BURSTS(MAX_BURSTS)
) u_kv_fetch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arvalid({axi_r1.arvalid, axi_r0.arvalid}),
    .arready({axi_r1.arready, axi_r0.arready}),
    .araddr({axi_r1.araddr, axi_r0.araddr}),
    .arlen({axi_r1.arlen, axi_r0.arlen}),
    .arsize({axi_r1.arsize, axi_r0.arsize}),
    .arburst({axi_r1.arburst, axi_r0.arburst}),
    .arid({axi_r1.arid, axi_r0.arid}),
    .rready({axi_r1.rready, axi_r0.rready}),
    .beat_valid({beat_v.valid, beat_k.valid}),
    .beat_ready({beat_v.ready, beat_k.ready}),
    .beat_data({beat_v.data, beat_k.data}),
    .beat_plane({beat_v.plane, beat_k.plane}),
    .beat_sop({beat_v.sop, beat_k.sop}),
    .beat_eop({beat_v.eop, beat_k.eop}),
    .beat_job_end({beat_v.job_end, beat_k.job_end}),
    .ev_valid(ev.valid),
    .ev_kind(ev.kind),
    .side_req_valid({
      copy_rd.req_valid, new_rd.req_valid, q_rd.req_valid, line_rd.req_valid, desc_rd.req_valid
    }),
    .side_req_ready({
      copy_rd.req_ready, new_rd.req_ready, q_rd.req_ready, line_rd.req_ready, desc_rd.req_ready
    }),
    .side_req_addr({
      copy_rd.req_addr, new_rd.req_addr, q_rd.req_addr, line_rd.req_addr, desc_rd.req_addr
    }),
    .side_req_beats({
      copy_rd.req_beats, new_rd.req_beats, q_rd.req_beats, line_rd.req_beats, desc_rd.req_beats
    }),
    .xlat_req_valid(xlat.req_valid),
    .xlat_req_ready(xlat.req_ready),
    .kv_beat(r_kv_valid),
    .kv_in_flight({
      g_plane[1].u_rob.region_flight[g_plane[1].u_rob.write_region],
      g_plane[0].u_rob.region_flight[g_plane[0].u_rob.write_region]
    }),
    .kv_last(r_last),
    .kv_expected_last({
      g_plane[1].u_rob.region_arrived[g_plane[1].u_rob.write_region] ==
                       g_plane[1].u_rob.region_beats[g_plane[1].u_rob.write_region] - 1'b1,
      g_plane[0].u_rob.region_arrived[g_plane[0].u_rob.write_region] ==
                       g_plane[0].u_rob.region_beats[g_plane[0].u_rob.write_region] - 1'b1
    }),
    .side_beat(r_side_valid),
    .side_space({u_copy.buffer_ready, u_control.buffer_ready}),
    .drain_push({g_plane[1].u_rob.out_push, g_plane[0].u_rob.out_push}),
    .drain_space({g_plane[1].u_rob.out_ready, g_plane[0].u_rob.out_ready}),
    .kv_issue(kv_valid & kv_taken),
    .kv_issue_epoch({u_xlat.entry_epoch[burst_entry[1]], u_xlat.entry_epoch[burst_entry[0]]}),
    .kv_issue_counted({u_xlat.counted[burst_entry[1]], u_xlat.counted[burst_entry[0]]}),
    .epoch(xlat.epoch),
    .release_valid(u_xlat.release_now),
    .release_busy(u_xlat.release_held ? u_xlat.out_held[u_xlat.release_index] :
                                        u_xlat.out_now[u_xlat.release_index]),
    .split(u_xlat.split),
    .held(u_xlat.held),
    .bursts_full({&g_plane[1].u_rob.region_flight, &g_plane[0].u_rob.region_flight}),
    .rob_full({!g_plane[1].u_rob.region_free, !g_plane[0].u_rob.region_free})
);
