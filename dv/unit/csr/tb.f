-f ${JY_ROOT}/rtl/jy_c2c.f
${JY_ROOT}/dv/unit/csr/tb_csr.sv
${JY_ROOT}/dv/unit/csr/tb_csr_nocache.sv
