rtl/walker/sk_bt_walker_pkg.sv
rtl/walker/sk_bt_walker_resp.sv
rtl/walker/sk_bt_walker_walks.sv
rtl/walker/sk_bt_walker_fence.sv
rtl/walker/sk_bt_walker.sv
