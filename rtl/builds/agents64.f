+define+RB_AGENTS=64
+define+RB_REQ_ENTRIES=384
-f rtl/rb_rtl.f
