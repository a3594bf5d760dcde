[tasks]
mode528 prove
mode256 prove
cover528 cover
cover256 cover

[options]
prove: mode prove
cover: mode cover
cover528: depth 60
cover256: depth 45

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
mode528: read_slang -D SYNTHESIS -D FORMAL -I . -G Flit256=0 --blackboxed-module jy_ide_stream --blackboxed-module jy_ghash --top jy_ide_tx_formal jy_pkg.sv jy_crypto_pkg.sv jy_ide_pkg.sv jy_aes.sv jy_crc16.sv jy_ghash.sv jy_ide_stream.sv jy_ide_tx.sv jy_ide_tx_props.sv jy_ide_tx_formal.sv
mode256: read_slang -D SYNTHESIS -D FORMAL -I . -G Flit256=1 --blackboxed-module jy_ide_stream --blackboxed-module jy_ghash --top jy_ide_tx_formal jy_pkg.sv jy_crypto_pkg.sv jy_ide_pkg.sv jy_aes.sv jy_crc16.sv jy_ghash.sv jy_ide_stream.sv jy_ide_tx.sv jy_ide_tx_props.sv jy_ide_tx_formal.sv
cover528: read_slang -D SYNTHESIS -D FORMAL -I . -G Flit256=0 --blackboxed-module jy_ide_stream --blackboxed-module jy_ghash --top jy_ide_tx_formal jy_pkg.sv jy_crypto_pkg.sv jy_ide_pkg.sv jy_aes.sv jy_crc16.sv jy_ghash.sv jy_ide_stream.sv jy_ide_tx.sv jy_ide_tx_props.sv jy_ide_tx_formal.sv
cover256: read_slang -D SYNTHESIS -D FORMAL -I . -G Flit256=1 --blackboxed-module jy_ide_stream --blackboxed-module jy_ghash --top jy_ide_tx_formal jy_pkg.sv jy_crypto_pkg.sv jy_ide_pkg.sv jy_aes.sv jy_crc16.sv jy_ghash.sv jy_ide_stream.sv jy_ide_tx.sv jy_ide_tx_props.sv jy_ide_tx_formal.sv
prep -top jy_ide_tx_formal
cutpoint -blackbox

[files]
../rtl/common/jy_assert.svh
../rtl/pkg/jy_pkg.sv
../rtl/ide/jy_crypto_pkg.sv
../rtl/ide/jy_ide_pkg.sv
../rtl/ide/jy_aes.sv
../rtl/link/jy_crc16.sv
../rtl/ide/jy_ghash.sv
../rtl/ide/jy_ide_stream.sv
../rtl/ide/jy_ide_tx.sv
jy_ide_tx_props.sv
jy_ide_tx_formal.sv
