sk_fifo.sv
sk_fifo_ram.sv
sk_reg_slice.sv
sk_rr_arb.sv
sk_wrr_arb.sv
sk_delay.sv
sk_popcount.sv
sk_prefix_count.sv
