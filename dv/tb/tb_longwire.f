+define+JY_WIRE_CYCLES=270
-f ${JY_ROOT}/dv/tb/tb.f
