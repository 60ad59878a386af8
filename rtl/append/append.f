rtl/append/sk_append_copy_fwd.sv
rtl/append/sk_append_copy_quant.sv
rtl/append/sk_append_copy_fill.sv
rtl/append/sk_append_copy_wdata.sv
rtl/append/sk_append_copy_rows.sv
rtl/append/sk_append_copy_read.sv
rtl/append/sk_append_copy_write.sv
rtl/append/sk_append_copy_copy.sv
rtl/append/sk_append_copy.sv
