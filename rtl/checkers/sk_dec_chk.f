sk_page_decoder_chk.sv
sk_qo_store_chk.sv
sk_append_copy_chk.sv
sk_bind_dec.sv
sk_append_copy_quant_chk.sv
sk_append_copy_wdata_chk.sv
sk_append_copy_read_chk.sv
sk_append_copy_write_chk.sv
sk_append_copy_copy_chk.sv
sk_append_copy_rows_chk.sv
sk_append_copy_bind_chk.sv
sk_comp_decoder_chk.sv
sk_comp_word_fifo_chk.sv
sk_compress_encoder_chk.sv
sk_compress_lane_chk.sv
sk_compress_pack_chk.sv
sk_bind_codec.sv
