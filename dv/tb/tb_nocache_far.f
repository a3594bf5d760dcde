+define+JY_CACHE_EN=0
+define+JY_FAR_CACHE_EN=1
-f ${JY_ROOT}/dv/tb/tb.f
