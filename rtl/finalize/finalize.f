sk_finalize_pkg.sv
sk_finalize_rows.sv
sk_finalize_norm.sv
sk_finalize_out.sv
sk_finalize_arb.sv
sk_finalize.sv
