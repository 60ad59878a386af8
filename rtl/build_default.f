-f rtl/sk_top.f
