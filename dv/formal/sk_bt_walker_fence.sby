[options]
mode prove

[engines]
abc pdr

[script]
read_slang sk_pkg.sv sk_inval_if.sv sk_bt_walker_pkg.sv sk_bt_walker_fence.sv sk_bt_walker_fence_prop_chk.sv sk_bt_walker_fence_formal.sv --top sk_bt_walker_fence_formal
prep -top sk_bt_walker_fence_formal

[files]
../../rtl/sk_pkg.sv
../../rtl/if/sk_inval_if.sv
../../rtl/walker/sk_bt_walker_pkg.sv
../../rtl/walker/sk_bt_walker_fence.sv
../../rtl/checkers/sk_bt_walker_fence_prop_chk.sv
sk_bt_walker_fence_formal.sv
