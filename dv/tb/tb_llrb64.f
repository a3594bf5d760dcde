+define+JY_LLRB_DEPTH=64
-f ${JY_ROOT}/dv/tb/tb.f
