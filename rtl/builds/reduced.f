+define+RB_TRACKERS=32
+define+RB_BI_ENTRIES=4
+define+RB_FILTER_WAYS=8
+define+RB_FILTER_SETS=256
+define+RB_FILTER_BANKS=4
-f rtl/rb_rtl.f
