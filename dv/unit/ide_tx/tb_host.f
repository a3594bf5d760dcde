+define+TB_HOST
-f ${JY_ROOT}/dv/unit/ide_tx/tb.f
