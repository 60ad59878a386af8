rtl/queue/sk_queue_pkg.sv
rtl/queue/sk_queue_ring.sv
rtl/queue/sk_queue_fetch.sv
rtl/queue/sk_queue_table.sv
rtl/queue/sk_queue_dispatch.sv
rtl/queue/sk_queue_record.sv
rtl/queue/sk_queue_mgr.sv
