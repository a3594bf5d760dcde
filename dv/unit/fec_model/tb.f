-f ${JY_ROOT}/rtl/jy_c2c.f
${JY_ROOT}/dv/unit/fec_model/tb_fec_model.sv
