+incdir+${JY_ROOT}/rtl/common
${JY_ROOT}/rtl/pkg/jy_pkg.sv
${JY_ROOT}/rtl/common/jy_ram_pkg.sv
-f ${JY_ROOT}/rtl/common/macros/macros.f
${JY_ROOT}/rtl/common/jy_ram_1r1w_macro.sv
${JY_ROOT}/rtl/common/jy_ram_1r1w.sv
${JY_ROOT}/rtl/link/jy_pack_hold.sv
${JY_ROOT}/rtl/link/jy_pack_owed.sv
${JY_ROOT}/rtl/link/jy_pack_assign.sv
${JY_ROOT}/rtl/link/jy_pack_build.sv
${JY_ROOT}/rtl/link/jy_pack_queue.sv
${JY_ROOT}/rtl/link/jy_pack_beat.sv
${JY_ROOT}/rtl/link/jy_pack.sv
${JY_ROOT}/rtl/link/jy_rxq.sv
${JY_ROOT}/rtl/link/jy_unpack_decode.sv
${JY_ROOT}/rtl/link/jy_unpack.sv
${JY_ROOT}/dv/unit/unpack/tb_unpack.sv
${JY_ROOT}/formal/jy_rxq_props.sv
