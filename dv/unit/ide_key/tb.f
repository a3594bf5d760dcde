+incdir+${JY_ROOT}/rtl/common
${JY_ROOT}/rtl/pkg/jy_pkg.sv
${JY_ROOT}/rtl/ide/jy_crypto_pkg.sv
${JY_ROOT}/rtl/ide/jy_ide_pkg.sv
${JY_ROOT}/rtl/ide/jy_ide_key.sv
${JY_ROOT}/dv/unit/ide_key/tb_ide_key.sv
