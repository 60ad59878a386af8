rtl/decoder/sk_page_decoder.sv
