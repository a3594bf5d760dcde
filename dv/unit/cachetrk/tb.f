-f ${JY_ROOT}/rtl/jy_c2c.f
${JY_ROOT}/dv/unit/cachetrk/tb_cachetrk.sv
