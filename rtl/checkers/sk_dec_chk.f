sk_page_decoder_chk.sv
sk_qo_store_chk.sv
sk_append_copy_chk.sv
sk_bind_dec.sv
