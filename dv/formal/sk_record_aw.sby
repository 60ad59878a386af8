[tasks]
writer
client

[options]
mode prove

[engines]
abc pdr

[script]
read_slang sk_pkg.sv sk_queue_pkg.sv sk_wr_if.sv sk_axi_wr_if.sv sk_fifo.sv sk_reg_slice.sv sk_wrr_arb.sv sk_rr_arb.sv sk_queue_record.sv sk_finalize_arb.sv sk_record_aw_formal.sv --top sk_record_aw_formal \
writer: -G WRITER=1
client: -G WRITER=0
prep -top sk_record_aw_formal

[files]
../../rtl/sk_pkg.sv
../../rtl/queue/sk_queue_pkg.sv
../../rtl/if/sk_wr_if.sv
../../rtl/if/sk_axi_wr_if.sv
../../rtl/common/sk_fifo.sv
../../rtl/common/sk_reg_slice.sv
../../rtl/common/sk_wrr_arb.sv
../../rtl/common/sk_rr_arb.sv
../../rtl/queue/sk_queue_record.sv
../../rtl/finalize/sk_finalize_arb.sv
sk_record_aw_formal.sv
