[tasks]
depth4_view2
depth8_view4

[options]
mode prove

[engines]
abc pdr

[script]
read_slang sk_pkg.sv sk_comp_word_fifo.sv sk_comp_word_fifo_prop_chk.sv sk_comp_word_fifo_formal.sv --top sk_comp_word_fifo_formal \
depth4_view2: -G DEPTH=4 -G VIEW=2
depth8_view4: -G DEPTH=8 -G VIEW=4
prep -top sk_comp_word_fifo_formal

[files]
../../rtl/sk_pkg.sv
../../rtl/decoder/sk_comp_word_fifo.sv
../../rtl/checkers/sk_comp_word_fifo_prop_chk.sv
sk_comp_word_fifo_formal.sv
