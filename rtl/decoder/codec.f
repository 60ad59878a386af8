sk_rice_sums.sv
sk_comp_word_fifo.sv
sk_comp_lane.sv
sk_comp_decoder.sv
../append/sk_compress_lane.sv
../append/sk_compress_out_fifo.sv
../append/sk_compress_pack.sv
../append/sk_compress_encoder.sv
