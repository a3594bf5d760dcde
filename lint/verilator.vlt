`verilator_config

// Package constants, types and helpers serve the testbench and the builds that leave logic out,
// so a constant that one build does not read is no fault
lint_off -rule UNUSEDPARAM -file "*/rtl/*_pkg.sv"

// Slot helpers take the whole slot and read the fields they decode
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pkg/jy_pkg.sv" -match "Bits of function variable*"

// The assertion macros disable on the reset, which Verilator counts as a synchronous use of it.
// The functional reset is itself a flop output on clk_i (jy_rst_ctrl), so the registers may also
// read it as data without a crossing.
lint_off -rule SYNCASYNCNET -file "*/rtl/*" -match "*flopped as both synchronous and async: '*rst_ni'"
lint_off -rule SYNCASYNCNET -file "*/rtl/*" -match "*flopped as both synchronous and async: 'por_rst_ni'"
lint_off -rule SYNCASYNCNET -file "*/rtl/top/jy_c2c.sv" -match "*flopped as both synchronous and async: 'jy_c2c.func_rst_n'"

// The CACHE_EN=0 build ties off the cache port and reads none of its inputs
lint_off -rule UNUSEDSIGNAL -file "*/rtl/top/jy_c2c.sv" -match "Signal is not used: 'cache_*_i'"
