[tasks]
cache prove
nocache prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
cache: read_slang -D SYNTHESIS -D FORMAL -I . -G CacheEn=1 --top jy_credit_formal jy_pkg.sv jy_credit.sv jy_credit_props.sv jy_credit_formal.sv
nocache: read_slang -D SYNTHESIS -D FORMAL -I . -G CacheEn=0 --top jy_credit_formal jy_pkg.sv jy_credit.sv jy_credit_props.sv jy_credit_formal.sv
cover: read_slang -D SYNTHESIS -D FORMAL -I . -G CacheEn=1 --top jy_credit_formal jy_pkg.sv jy_credit.sv jy_credit_props.sv jy_credit_formal.sv
prep -top jy_credit_formal

[files]
../rtl/common/jy_assert.svh
../rtl/pkg/jy_pkg.sv
../rtl/link/jy_credit.sv
jy_credit_props.sv
jy_credit_formal.sv
