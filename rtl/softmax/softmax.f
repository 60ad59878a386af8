rtl/softmax/sk_softmax_sbuf.sv
rtl/softmax/sk_softmax_arrive.sv
rtl/softmax/sk_softmax_prep.sv
rtl/softmax/sk_softmax_exp.sv
rtl/softmax/sk_softmax_row.sv
rtl/softmax/sk_softmax.sv
