+define+RB_AGENTS=16
-f rtl/rb_rtl.f
