[tasks]
depth8 prove
depth4 prove
mode16 prove
cover
mode16_cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
mode16_cover: mode cover
mode16_cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices
mode16_cover: smtbmc yices

[script]
depth8: read_slang -D SYNTHESIS -D FORMAL -I . -G LlrbDepth=8 -G CheckReplay=0 --blackboxed-module jy_macro_1p_model --top jy_llr_formal jy_pkg.sv jy_ram_pkg.sv jy_macro_1p_model.sv fakeram7_256x256.sv fakeram7_64x256.sv fakeram_256x128.sv fakeram_256x64.sv fakeram7_128x64.sv jy_ram_1p_macro.sv jy_ram_1p.sv jy_llr_pkg.sv jy_llr_local.sv jy_llr_remote.sv jy_llr.sv jy_llr_props.sv jy_llr_formal.sv
depth4: read_slang -D SYNTHESIS -D FORMAL -I . -G LlrbDepth=4 --blackboxed-module jy_macro_1p_model --top jy_llr_formal jy_pkg.sv jy_ram_pkg.sv jy_macro_1p_model.sv fakeram7_256x256.sv fakeram7_64x256.sv fakeram_256x128.sv fakeram_256x64.sv fakeram7_128x64.sv jy_ram_1p_macro.sv jy_ram_1p.sv jy_llr_pkg.sv jy_llr_local.sv jy_llr_remote.sv jy_llr.sv jy_llr_props.sv jy_llr_formal.sv
mode16: read_slang -D SYNTHESIS -D FORMAL -I . -G LlrbDepth=16 -G CheckReplay=0 -G Flit256=1 --blackboxed-module jy_macro_1p_model --top jy_llr_formal jy_pkg.sv jy_ram_pkg.sv jy_macro_1p_model.sv fakeram7_256x256.sv fakeram7_64x256.sv fakeram_256x128.sv fakeram_256x64.sv fakeram7_128x64.sv jy_ram_1p_macro.sv jy_ram_1p.sv jy_llr_pkg.sv jy_llr_local.sv jy_llr_remote.sv jy_llr.sv jy_llr_props.sv jy_llr_formal.sv
mode16_cover: read_slang -D SYNTHESIS -D FORMAL -I . -G LlrbDepth=16 -G CheckReplay=0 -G Flit256=1 --blackboxed-module jy_macro_1p_model --top jy_llr_formal jy_pkg.sv jy_ram_pkg.sv jy_macro_1p_model.sv fakeram7_256x256.sv fakeram7_64x256.sv fakeram_256x128.sv fakeram_256x64.sv fakeram7_128x64.sv jy_ram_1p_macro.sv jy_ram_1p.sv jy_llr_pkg.sv jy_llr_local.sv jy_llr_remote.sv jy_llr.sv jy_llr_props.sv jy_llr_formal.sv
cover: read_slang -D SYNTHESIS -D FORMAL -I . -G LlrbDepth=4 --blackboxed-module jy_macro_1p_model --top jy_llr_formal jy_pkg.sv jy_ram_pkg.sv jy_macro_1p_model.sv fakeram7_256x256.sv fakeram7_64x256.sv fakeram_256x128.sv fakeram_256x64.sv fakeram7_128x64.sv jy_ram_1p_macro.sv jy_ram_1p.sv jy_llr_pkg.sv jy_llr_local.sv jy_llr_remote.sv jy_llr.sv jy_llr_props.sv jy_llr_formal.sv
prep -top jy_llr_formal
cutpoint -blackbox

[files]
../rtl/common/jy_assert.svh
../rtl/pkg/jy_pkg.sv
../rtl/common/jy_ram_pkg.sv
../rtl/common/macros/jy_macro_1p_model.sv
../rtl/common/macros/fakeram7_256x256.sv
../rtl/common/macros/fakeram7_64x256.sv
../rtl/common/macros/fakeram_256x128.sv
../rtl/common/macros/fakeram_256x64.sv
../rtl/common/macros/fakeram7_128x64.sv
../rtl/common/jy_ram_1p_macro.sv
../rtl/common/jy_ram_1p.sv
../rtl/link/jy_llr_pkg.sv
../rtl/link/jy_llr_local.sv
../rtl/link/jy_llr_remote.sv
../rtl/link/jy_llr.sv
jy_llr_props.sv
jy_llr_formal.sv
