+incdir+${JY_ROOT}/rtl/common
${JY_ROOT}/rtl/pkg/jy_pkg.sv
${JY_ROOT}/rtl/pkg/jy_reg_pkg.sv
${JY_ROOT}/rtl/link/jy_fec_pkg.sv
${JY_ROOT}/rtl/common/jy_sync2.sv
${JY_ROOT}/rtl/phy/jy_phy_pkg.sv
${JY_ROOT}/rtl/phy/jy_lphy_align.sv
${JY_ROOT}/rtl/phy/jy_lphy_deskew.sv
${JY_ROOT}/rtl/phy/jy_lphy_rx.sv
${JY_ROOT}/rtl/phy/jy_lphy_tx.sv
${JY_ROOT}/rtl/phy/jy_sideband.sv
${JY_ROOT}/rtl/phy/jy_train.sv
${JY_ROOT}/dv/unit/train/tb_train_lanes.sv
${JY_ROOT}/dv/unit/train/tb_train_end.sv
${JY_ROOT}/dv/unit/train/tb_train.sv
${JY_ROOT}/dv/unit/train/tb_train_incapable.sv
