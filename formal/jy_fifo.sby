[tasks]
depth4 prove
depth3 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth4: read_slang -D SYNTHESIS -D FORMAL -I . -G Depth=4 -G Width=8 --top jy_fifo_formal jy_fifo.sv jy_fifo_props.sv jy_fifo_formal.sv
depth3: read_slang -D SYNTHESIS -D FORMAL -I . -G Depth=3 -G Width=8 --top jy_fifo_formal jy_fifo.sv jy_fifo_props.sv jy_fifo_formal.sv
cover: read_slang -D SYNTHESIS -D FORMAL -I . -G Depth=4 -G Width=8 --top jy_fifo_formal jy_fifo.sv jy_fifo_props.sv jy_fifo_formal.sv
prep -top jy_fifo_formal

[files]
../rtl/common/jy_assert.svh
../rtl/common/jy_fifo.sv
jy_fifo_props.sv
jy_fifo_formal.sv
