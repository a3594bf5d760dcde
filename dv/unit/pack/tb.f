+incdir+${JY_ROOT}/rtl/common
${JY_ROOT}/rtl/pkg/jy_pkg.sv
${JY_ROOT}/rtl/link/jy_pack_hold.sv
${JY_ROOT}/rtl/link/jy_pack_owed.sv
${JY_ROOT}/rtl/link/jy_pack_assign.sv
${JY_ROOT}/rtl/link/jy_pack_build.sv
${JY_ROOT}/rtl/link/jy_pack_queue.sv
${JY_ROOT}/rtl/link/jy_pack_beat.sv
${JY_ROOT}/rtl/link/jy_pack.sv
${JY_ROOT}/dv/unit/pack/tb_pack.sv
${JY_ROOT}/dv/unit/pack/tb_pack_nocache.sv
