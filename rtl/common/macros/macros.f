${JY_ROOT}/rtl/common/macros/jy_macro_1p_model.sv
${JY_ROOT}/rtl/common/macros/jy_macro_1r1w_model.sv
${JY_ROOT}/rtl/common/macros/fakeram7_256x256.sv
${JY_ROOT}/rtl/common/macros/fakeram7_64x256.sv
${JY_ROOT}/rtl/common/macros/fakeram_256x128.sv
${JY_ROOT}/rtl/common/macros/fakeram_256x64.sv
${JY_ROOT}/rtl/common/macros/fakeram7_128x64.sv
${JY_ROOT}/rtl/common/macros/fakeregfile_128x64.sv
${JY_ROOT}/rtl/common/macros/fakeregfile_64x64.sv
${JY_ROOT}/rtl/common/macros/fakeregfile_32x46.sv
