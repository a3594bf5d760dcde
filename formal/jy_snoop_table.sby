[tasks]
entries3 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . -G Entries=3 -G Tags=4 --top jy_snoop_table_formal jy_pkg.sv jy_snoop_table.sv jy_snoop_table_props.sv jy_snoop_table_formal.sv
prep -top jy_snoop_table_formal

[files]
../rtl/common/jy_assert.svh
../rtl/pkg/jy_pkg.sv
../rtl/track/jy_snoop_table.sv
jy_snoop_table_props.sv
jy_snoop_table_formal.sv
