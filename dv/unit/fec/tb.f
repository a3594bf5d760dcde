+incdir+${JY_ROOT}/rtl/common
${JY_ROOT}/rtl/pkg/jy_pkg.sv
${JY_ROOT}/rtl/link/jy_fec_pkg.sv
${JY_ROOT}/rtl/link/jy_gf_pkg.sv
${JY_ROOT}/rtl/link/jy_fec_crc64.sv
${JY_ROOT}/rtl/link/jy_fec_rem.sv
${JY_ROOT}/rtl/link/jy_fec_locate.sv
${JY_ROOT}/rtl/link/jy_fec_tx.sv
${JY_ROOT}/rtl/link/jy_fec_rx.sv
${JY_ROOT}/formal/jy_fec_decode_props.sv
${JY_ROOT}/formal/jy_fec_decode_formal.sv
${JY_ROOT}/formal/jy_fec_rem_formal.sv
${JY_ROOT}/dv/unit/fec/tb_fec.sv
