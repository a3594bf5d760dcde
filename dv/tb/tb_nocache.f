+define+JY_CACHE_EN=0
-f ${JY_ROOT}/dv/tb/tb.f
