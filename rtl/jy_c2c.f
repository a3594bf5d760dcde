+incdir+${JY_ROOT}/rtl/common
+incdir+${JY_ROOT}/rtl/track
${JY_ROOT}/rtl/pkg/jy_pkg.sv
${JY_ROOT}/rtl/pkg/jy_reg_pkg.sv
${JY_ROOT}/rtl/link/jy_fec_pkg.sv
${JY_ROOT}/rtl/link/jy_gf_pkg.sv
${JY_ROOT}/rtl/link/jy_fec_crc64.sv
${JY_ROOT}/rtl/link/jy_fec_rem.sv
${JY_ROOT}/rtl/link/jy_fec_locate.sv
${JY_ROOT}/rtl/link/jy_fec_tx.sv
${JY_ROOT}/rtl/link/jy_fec_rx.sv
${JY_ROOT}/rtl/ide/jy_crypto_pkg.sv
${JY_ROOT}/rtl/ide/jy_aes.sv
${JY_ROOT}/rtl/ide/jy_ghash.sv
${JY_ROOT}/rtl/ide/jy_ide_pkg.sv
${JY_ROOT}/rtl/ide/jy_ide_key.sv
${JY_ROOT}/rtl/ide/jy_ide_stream.sv
${JY_ROOT}/rtl/ide/jy_ide_tx.sv
${JY_ROOT}/rtl/ide/jy_ide_rx.sv
${JY_ROOT}/rtl/common/jy_ram_pkg.sv
-f ${JY_ROOT}/rtl/common/macros/macros.f
${JY_ROOT}/rtl/common/jy_sync2.sv
${JY_ROOT}/rtl/common/jy_fifo.sv
${JY_ROOT}/rtl/common/jy_ram_1p_macro.sv
${JY_ROOT}/rtl/common/jy_ram_1r1w_macro.sv
${JY_ROOT}/rtl/common/jy_ram_1p.sv
${JY_ROOT}/rtl/common/jy_ram_1r1w.sv
${JY_ROOT}/rtl/phy/jy_phy_pkg.sv
${JY_ROOT}/rtl/phy/jy_lphy_align.sv
${JY_ROOT}/rtl/phy/jy_lphy_deskew.sv
${JY_ROOT}/rtl/phy/jy_lphy_rx.sv
${JY_ROOT}/rtl/phy/jy_lphy_tx.sv
${JY_ROOT}/rtl/phy/jy_sideband.sv
${JY_ROOT}/rtl/phy/jy_train.sv
${JY_ROOT}/rtl/link/jy_crc16.sv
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
${JY_ROOT}/rtl/track/jy_memtrk.sv
${JY_ROOT}/rtl/track/jy_snoop_table.sv
${JY_ROOT}/rtl/track/jy_cachetrk_pkg.sv
${JY_ROOT}/rtl/track/jy_cachetrk_entries.sv
${JY_ROOT}/rtl/track/jy_cachetrk_cmp.sv
${JY_ROOT}/rtl/track/jy_cachetrk_snoop.sv
${JY_ROOT}/rtl/track/jy_cachetrk.sv
${JY_ROOT}/rtl/csr/jy_csr_ide.sv
${JY_ROOT}/rtl/csr/jy_csr.sv
${JY_ROOT}/rtl/top/jy_rst_ctrl.sv
${JY_ROOT}/rtl/top/jy_c2c_link.sv
${JY_ROOT}/rtl/top/jy_c2c.sv
