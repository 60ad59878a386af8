rtl/score/sk_tile_fill.sv
rtl/score/sk_score_qload.sv
rtl/score/sk_score_mac.sv
rtl/score/sk_score_drain.sv
rtl/score/sk_score_array.sv
