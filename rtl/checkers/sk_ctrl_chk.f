rtl/checkers/sk_regs_chk.sv
rtl/checkers/sk_queue_mgr_chk.sv
rtl/checkers/sk_queue_ring_chk.sv
rtl/checkers/sk_queue_dispatch_chk.sv
rtl/checkers/sk_queue_table_chk.sv
rtl/checkers/sk_queue_record_chk.sv
rtl/checkers/sk_bind_ctrl.sv
