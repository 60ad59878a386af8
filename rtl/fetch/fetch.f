rtl/fetch/sk_kv_fetch_pkg.sv
rtl/fetch/sk_kv_fetch_jobs.sv
rtl/fetch/sk_kv_fetch_xlat.sv
rtl/fetch/sk_kv_fetch_issue.sv
rtl/fetch/sk_kv_fetch_rob.sv
rtl/fetch/sk_kv_fetch_side.sv
rtl/fetch/sk_kv_fetch_port.sv
rtl/fetch/sk_kv_fetch.sv
