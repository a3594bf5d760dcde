+define+JY_SPARE_LANES=0
-f ${JY_ROOT}/dv/tb/tb.f
