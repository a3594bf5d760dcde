+define+JY_FAR_RTL
-f ${JY_ROOT}/dv/tb/tb.f
