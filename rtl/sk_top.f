rtl/sk_pkg.sv
rtl/if/sk_axi_rd_if.sv
rtl/if/sk_axi_wr_if.sv
rtl/if/sk_beat_if.sv
rtl/if/sk_cfg_if.sv
rtl/if/sk_cmd_if.sv
rtl/if/sk_ctx_if.sv
rtl/if/sk_dispatch_if.sv
rtl/if/sk_done_if.sv
rtl/if/sk_elem_if.sv
rtl/if/sk_event_if.sv
rtl/if/sk_fwd_if.sv
rtl/if/sk_inval_if.sv
rtl/if/sk_ml_if.sv
rtl/if/sk_orw_if.sv
rtl/if/sk_prow_if.sv
rtl/if/sk_qrd_if.sv
rtl/if/sk_rd_if.sv
rtl/if/sk_score_if.sv
rtl/if/sk_stat_if.sv
rtl/if/sk_wr_if.sv
rtl/if/sk_xlat_if.sv
-F rtl/common/common.f
-F rtl/ram/ram.f
-F rtl/arith/arith.f
-f rtl/regs/regs.f
-f rtl/queue/queue.f
-f rtl/walker/walker.f
-f rtl/fetch/fetch.f
-F rtl/decoder/codec.f
-f rtl/decoder/decoder.f
-f rtl/qo/qo.f
-f rtl/score/score.f
-f rtl/softmax/softmax.f
-f rtl/value/value.f
-F rtl/finalize/finalize.f
-f rtl/append/append.f
rtl/top/sk_top.sv
