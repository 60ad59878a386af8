rtl/value/sk_value_vbuf.sv
rtl/value/sk_value_pbuf.sv
rtl/value/sk_value_mask.sv
rtl/value/sk_value_mac.sv
rtl/value/sk_value_array.sv
