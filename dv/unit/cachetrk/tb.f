-f ${JY_ROOT}/rtl/jy_c2c.f
${JY_ROOT}/dv/unit/cachetrk/tb_cachetrk.sv
${JY_ROOT}/formal/jy_cachetrk_props.sv
${JY_ROOT}/formal/jy_snoop_table_props.sv
