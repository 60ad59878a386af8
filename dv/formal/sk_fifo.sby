[tasks]
flop_depth3
flop_depth4
ram_depth4
ram_depth5

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL sk_pkg.sv sk_fifo.sv sk_fifo_ram.sv sk_ram_1r1w.sv sk_ram_1r1w_macro.sv sk_fifo_prop_chk.sv sk_fifo_formal.sv --top sk_fifo_formal \
flop_depth3: -G DEPTH=3
flop_depth4: -G DEPTH=4
ram_depth4: -G DEPTH=4 -G RAM=1
ram_depth5: -G DEPTH=5 -G RAM=1
prep -top sk_fifo_formal

[files]
../../rtl/sk_pkg.sv
../../rtl/common/sk_fifo.sv
../../rtl/common/sk_fifo_ram.sv
../../rtl/ram/sk_ram_1r1w.sv
../../rtl/ram/sk_ram_1r1w_macro.sv
../../rtl/checkers/sk_fifo_prop_chk.sv
sk_fifo_formal.sv
