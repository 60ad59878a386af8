// Top-level cover checker bind

bind sk_top sk_top_cover_chk u_top_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pause({cfg.ring[3].pause, cfg.ring[2].pause, cfg.ring[1].pause, cfg.ring[0].pause}),
    .drain_request(cfg.drain_request),
    .abort_request(cfg.abort_request),
    .queued({
      u_queue_mgr.g_ring[3].u_ring.announced,
      u_queue_mgr.g_ring[2].u_ring.announced,
      u_queue_mgr.g_ring[1].u_ring.announced,
      u_queue_mgr.g_ring[0].u_ring.announced
    }),
    .running(u_queue_mgr.queue_busy),
    .bursts_out({
      |u_kv_fetch.g_plane[1].u_rob.region_flight, |u_kv_fetch.g_plane[0].u_rob.region_flight
    })
);
