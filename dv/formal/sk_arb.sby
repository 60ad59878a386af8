[tasks]
rr_n3
rr_n4
wrr_n3_w2
wrr_n4_w3

[options]
mode prove

[engines]
abc pdr

[script]
read_slang sk_rr_arb.sv sk_wrr_arb.sv sk_arb_prop_chk.sv sk_arb_formal.sv --top sk_arb_formal \
rr_n3: -G N=3
rr_n4: -G N=4
wrr_n3_w2: -G N=3 -G WEIGHT_WIDTH=2 -G WEIGHTED=1
wrr_n4_w3: -G N=4 -G WEIGHT_WIDTH=3 -G WEIGHTED=1
prep -top sk_arb_formal

[files]
../../rtl/common/sk_rr_arb.sv
../../rtl/common/sk_wrr_arb.sv
../../rtl/checkers/sk_arb_prop_chk.sv
sk_arb_formal.sv
