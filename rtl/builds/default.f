-f rtl/rb_rtl.f
