+define+RB_TRACKERS=32
+define+RB_BI_ENTRIES=4
-f rtl/rb_rtl.f
