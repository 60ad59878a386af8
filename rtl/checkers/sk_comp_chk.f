sk_score_array_chk.sv
sk_score_drain_chk.sv
sk_tile_fill_chk.sv
sk_softmax_chk.sv
sk_softmax_arrive_chk.sv
sk_softmax_exp_chk.sv
sk_softmax_row_chk.sv
sk_value_array_chk.sv
sk_value_mac_chk.sv
sk_bind_comp.sv
