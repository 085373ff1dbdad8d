+define+RB_FILTER_WAYS=16
+define+RB_FILTER_SETS=64
+define+RB_FILTER_BANKS=2
-f rtl/rb_rtl.f
