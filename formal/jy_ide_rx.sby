[tasks]
epochs prove
compares prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 28

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
epochs: read_slang -D SYNTHESIS -D FORMAL -D EPOCHS_ONLY -I . -G Records=2 -G Longest528=11 -G Longest256=9 --blackboxed-module jy_ide_stream --blackboxed-module jy_ghash --top jy_ide_rx_formal jy_pkg.sv jy_crypto_pkg.sv jy_ide_pkg.sv jy_crc16.sv jy_aes.sv jy_ghash.sv jy_ide_stream.sv jy_ide_rx.sv jy_ide_rx_props.sv jy_ide_rx_formal.sv
compares: read_slang -D SYNTHESIS -D FORMAL -D COMPARES_ONLY -I . -G Records=2 -G Longest528=11 -G Longest256=9 --blackboxed-module jy_ide_stream --blackboxed-module jy_ghash --top jy_ide_rx_formal jy_pkg.sv jy_crypto_pkg.sv jy_ide_pkg.sv jy_crc16.sv jy_aes.sv jy_ghash.sv jy_ide_stream.sv jy_ide_rx.sv jy_ide_rx_props.sv jy_ide_rx_formal.sv
cover: read_slang -D SYNTHESIS -D FORMAL -I . -G Records=2 -G Longest528=11 -G Longest256=9 -G Gap528=2 -G Gap256=1 --blackboxed-module jy_ide_stream --blackboxed-module jy_ghash --top jy_ide_rx_formal jy_pkg.sv jy_crypto_pkg.sv jy_ide_pkg.sv jy_crc16.sv jy_aes.sv jy_ghash.sv jy_ide_stream.sv jy_ide_rx.sv jy_ide_rx_props.sv jy_ide_rx_formal.sv
prep -top jy_ide_rx_formal
cutpoint -blackbox

[files]
../rtl/common/jy_assert.svh
../rtl/pkg/jy_pkg.sv
../rtl/ide/jy_crypto_pkg.sv
../rtl/ide/jy_ide_pkg.sv
../rtl/link/jy_crc16.sv
../rtl/ide/jy_aes.sv
../rtl/ide/jy_ghash.sv
../rtl/ide/jy_ide_stream.sv
../rtl/ide/jy_ide_rx.sv
jy_ide_rx_props.sv
jy_ide_rx_formal.sv
