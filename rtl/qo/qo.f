rtl/qo/sk_qo_store_q.sv
rtl/qo/sk_qo_store_ml.sv
rtl/qo/sk_qo_store_o.sv
rtl/qo/sk_qo_store.sv
