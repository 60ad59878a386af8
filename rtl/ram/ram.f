sk_ram_sp_macro.sv
sk_ram_1r1w_macro.sv
sk_ram_sp.sv
sk_ram_1r1w.sv
