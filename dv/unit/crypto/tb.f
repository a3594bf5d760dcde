+incdir+${JY_ROOT}/rtl/common
${JY_ROOT}/rtl/ide/jy_crypto_pkg.sv
${JY_ROOT}/rtl/ide/jy_aes.sv
${JY_ROOT}/rtl/ide/jy_ghash.sv
${JY_ROOT}/dv/unit/crypto/tb_crypto.sv
