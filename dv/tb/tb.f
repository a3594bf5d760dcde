-f ${JY_ROOT}/rtl/jy_c2c.f
+incdir+${JY_ROOT}/dv/tb
${JY_ROOT}/dv/tb/tb_random_pkg.sv
${JY_ROOT}/dv/tb/tb_model_pkg.sv
${JY_ROOT}/dv/tb/tb_lane_channel.sv
${JY_ROOT}/dv/tb/tb_sideband_faults.sv
${JY_ROOT}/dv/tb/tb_axi_mem.sv
${JY_ROOT}/dv/tb/tb_cache.sv
${JY_ROOT}/dv/tb/tb_host_agent.sv
${JY_ROOT}/dv/tb/tb_hend.sv
${JY_ROOT}/dv/tb/tb_c2c.sv
