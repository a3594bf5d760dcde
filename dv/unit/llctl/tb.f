+incdir+${JY_ROOT}/rtl/common
${JY_ROOT}/rtl/pkg/jy_pkg.sv
${JY_ROOT}/rtl/pkg/jy_reg_pkg.sv
${JY_ROOT}/rtl/ide/jy_crypto_pkg.sv
${JY_ROOT}/rtl/ide/jy_ide_pkg.sv
${JY_ROOT}/rtl/link/jy_fec_pkg.sv
${JY_ROOT}/rtl/link/jy_gf_pkg.sv
${JY_ROOT}/rtl/common/jy_ram_pkg.sv
-f ${JY_ROOT}/rtl/common/macros/macros.f
${JY_ROOT}/rtl/common/jy_ram_1p_macro.sv
${JY_ROOT}/rtl/common/jy_ram_1p.sv
${JY_ROOT}/rtl/link/jy_crc16.sv
${JY_ROOT}/rtl/link/jy_fec_crc64.sv
${JY_ROOT}/rtl/link/jy_fec_rem.sv
${JY_ROOT}/rtl/link/jy_fec_locate.sv
${JY_ROOT}/rtl/link/jy_fec_tx.sv
${JY_ROOT}/rtl/link/jy_fec_rx.sv
${JY_ROOT}/rtl/link/jy_llctl_check_pkg.sv
${JY_ROOT}/rtl/link/jy_llctl_rx256.sv
${JY_ROOT}/rtl/link/jy_llctl_rx_slots.sv
${JY_ROOT}/rtl/link/jy_llctl_rx.sv
${JY_ROOT}/rtl/link/jy_llctl_build.sv
${JY_ROOT}/rtl/link/jy_llctl.sv
${JY_ROOT}/rtl/link/jy_llr_pkg.sv
${JY_ROOT}/rtl/link/jy_llr_local.sv
${JY_ROOT}/rtl/link/jy_llr_remote.sv
${JY_ROOT}/rtl/link/jy_llr.sv
${JY_ROOT}/rtl/link/jy_credit.sv
${JY_ROOT}/dv/unit/llctl/llctl_ide_tx.sv
${JY_ROOT}/dv/unit/llctl/llctl_end.sv
${JY_ROOT}/dv/unit/llctl/tb_llctl.sv
${JY_ROOT}/dv/unit/llctl/tb_llctl_small.sv
${JY_ROOT}/dv/unit/llctl/tb_llctl_llrb64.sv
${JY_ROOT}/dv/unit/llctl/tb_llctl256.sv
${JY_ROOT}/dv/unit/llctl/tb_llctl256_nocache.sv
${JY_ROOT}/dv/unit/llctl/tb_llctl_fields.sv
${JY_ROOT}/dv/unit/llctl/tb_llctl_fields_nocache.sv
${JY_ROOT}/dv/unit/llctl/tb_llctl_fields_host.sv
${JY_ROOT}/dv/unit/llctl/tb_llctl_rx256.sv
${JY_ROOT}/dv/unit/llctl/tb_llctl_rx256_nocache.sv
${JY_ROOT}/dv/unit/llctl/tb_llctl_rx256_host.sv
${JY_ROOT}/dv/unit/llctl/tb_llctl_ide_rx.sv
${JY_ROOT}/formal/jy_credit_props.sv
${JY_ROOT}/formal/jy_llr_props.sv
