[options]
mode prove

[engines]
abc pdr

[script]
read_slang sk_pkg.sv sk_arith_pkg.sv sk_arith_valid_pipe.sv sk_fp32_mul.sv sk_fifo.sv sk_delay.sv sk_score_drain.sv sk_score_drain_prop_chk.sv sk_score_drain_formal.sv --top sk_score_drain_formal
prep -top sk_score_drain_formal

[files]
../../rtl/sk_pkg.sv
../../rtl/arith/sk_arith_pkg.sv
../../rtl/arith/sk_arith_valid_pipe.sv
../../rtl/arith/sk_fp32_mul.sv
../../rtl/common/sk_fifo.sv
../../rtl/common/sk_delay.sv
../../rtl/score/sk_score_drain.sv
../../rtl/checkers/sk_score_drain_prop_chk.sv
sk_score_drain_formal.sv
