[tasks]
ports4 prove
ports2 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
ports4: read_slang -D SYNTHESIS -D FORMAL -I . -G Depth=8 -G Width=4 -G Ports=4 --top jy_rxq_formal jy_ram_pkg.sv jy_ram_1r1w.sv jy_rxq.sv jy_rxq_props.sv jy_rxq_formal.sv
ports2: read_slang -D SYNTHESIS -D FORMAL -I . -G Depth=8 -G Width=4 -G Ports=2 --top jy_rxq_formal jy_ram_pkg.sv jy_ram_1r1w.sv jy_rxq.sv jy_rxq_props.sv jy_rxq_formal.sv
cover: read_slang -D SYNTHESIS -D FORMAL -I . -G Depth=8 -G Width=4 -G Ports=4 --top jy_rxq_formal jy_ram_pkg.sv jy_ram_1r1w.sv jy_rxq.sv jy_rxq_props.sv jy_rxq_formal.sv
prep -top jy_rxq_formal

[files]
../rtl/common/jy_assert.svh
../rtl/common/jy_ram_pkg.sv
../rtl/common/jy_ram_1r1w.sv
../rtl/link/jy_rxq.sv
jy_rxq_props.sv
jy_rxq_formal.sv
