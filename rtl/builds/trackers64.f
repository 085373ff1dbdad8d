+define+RB_TRACKERS=64
-f rtl/rb_rtl.f
