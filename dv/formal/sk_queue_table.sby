[options]
mode prove

[engines]
abc pdr

[script]
read_slang sk_pkg.sv sk_queue_pkg.sv sk_queue_table.sv sk_queue_table_prop_chk.sv sk_queue_table_formal.sv --top sk_queue_table_formal
prep -top sk_queue_table_formal

[files]
../../rtl/sk_pkg.sv
../../rtl/queue/sk_queue_pkg.sv
../../rtl/queue/sk_queue_table.sv
../../rtl/checkers/sk_queue_table_prop_chk.sv
sk_queue_table_formal.sv
