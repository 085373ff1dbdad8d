+define+RB_AGENTS=8
-f rtl/rb_rtl.f
