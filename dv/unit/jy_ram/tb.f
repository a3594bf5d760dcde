-f ${JY_ROOT}/rtl/jy_c2c.f
${JY_ROOT}/dv/unit/jy_ram/tb_jy_ram_1p_check.sv
${JY_ROOT}/dv/unit/jy_ram/tb_jy_ram_1r1w_check.sv
${JY_ROOT}/dv/unit/jy_ram/tb_jy_ram.sv
