sk_page_decoder_chk.sv
sk_qo_store_chk.sv
sk_append_copy_chk.sv
sk_bind_dec.sv
sk_append_copy_quant_chk.sv
sk_append_copy_wdata_chk.sv
sk_append_copy_read_chk.sv
sk_append_copy_write_chk.sv
sk_append_copy_copy_chk.sv
sk_append_copy_bind_chk.sv
