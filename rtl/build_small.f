-f rtl/sk_top.f
-GLANES=64
-GMAX_HEAD_DIM=64
-GMAX_BURSTS=1
-GBTC_ENTRIES=16
