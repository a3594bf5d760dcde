-f ${JY_ROOT}/rtl/jy_c2c.f
${JY_ROOT}/dv/unit/memtrk/tb_memtrk.sv
${JY_ROOT}/dv/unit/memtrk/tb_memtrk_small.sv
${JY_ROOT}/formal/jy_fifo_props.sv
