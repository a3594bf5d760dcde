+incdir+${JY_ROOT}/rtl/common
${JY_ROOT}/rtl/pkg/jy_pkg.sv
${JY_ROOT}/rtl/common/jy_sync2.sv
${JY_ROOT}/rtl/phy/jy_phy_pkg.sv
${JY_ROOT}/rtl/phy/jy_sideband.sv
${JY_ROOT}/dv/unit/sideband/tb_sideband.sv
