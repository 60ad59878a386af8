sk_finalize_chk.sv
sk_finalize_rows_chk.sv
sk_finalize_norm_chk.sv
sk_finalize_out_chk.sv
sk_finalize_arb_chk.sv
sk_bind_final.sv
