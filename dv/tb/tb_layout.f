+define+JY_LLRB_DEPTH=64
+define+JY_MEM_TRACKERS=32
+define+JY_CACHE_TRACKERS=32
-f ${JY_ROOT}/dv/tb/tb.f
