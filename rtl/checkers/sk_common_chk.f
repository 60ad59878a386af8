sk_reset_chk.sv
sk_handshake_chk.sv
sk_fifo_chk.sv
sk_fifo_ram_chk.sv
sk_reg_slice_chk.sv
sk_arb_chk.sv
sk_delay_chk.sv
sk_ram_chk.sv
sk_common_chk_bind.sv
