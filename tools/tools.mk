# Tool commands for the Makefile

TOOLS_DIR := $(JY_ROOT)/tools

# Tools that the flow needs on PATH
TOOL_PROGRAMS := poppy gatesyn laypnr eqcheck

# Simulator: one test, filled in by the test runner. With more than one build thread the
# simulator spends about twice the CPU time on a test, for the same log.
SIM_TEST_CMD := poppy sim --threads 1 --build-threads 1 -f {filelist} {cfiles} --top {top} --seed {seed} {plusargs}

# C model of the tests, built once per set of C files and loaded by the simulator in place of
# {cfiles}. The simulator writes svdpi.h only into its own work folder, so the build takes
# Verilator's copy of the standard header.
SIM_MODEL_BUILD_CMD = cc -O2 -shared -fPIC -I$(SIM_DPI_INCLUDE) -o {library}.so {sources}
SIM_MODEL_LOAD := -sv_lib {library}
SIM_DPI_INCLUDE = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

# Simulator messages that fail a test
SIM_ERROR_PATTERN := ^(ERROR|FATAL):|^poppy: error|: error:|fatal error:

# Simulator: one gate-level test, with the timing of the cell models left out
GATE_SIM_TEST_CMD := poppy sim --threads 1 -nospecify -f {filelist} {cfiles} --top {top} --seed {seed} {plusargs}

# Simulator messages of a failed check in a running test, and of a failed build
SIM_CHECK_ERROR_PATTERN := ^(ERROR|FATAL):
SIM_BUILD_ERROR_PATTERN := ^poppy: error|: error:|fatal error:

# Synthesis lint: refuse latches, loops, undriven and multiply driven nets
# elab_cmd(top, parameters, black boxes, file list)
elab_cmd = gatesyn lint --top $(1) --rules chip --no-latches \
  $(addprefix -G ,$(2)) $(addprefix --blackbox ,$(3)) -f $(4)

# Synthesis lint warnings that fail elab as well: an indexed read that can pass the end of its
# array, whose result the netlist leaves free
ELAB_ERROR_PATTERN := ^Warning: \[SV-276\]

# Synthesis with the script in this folder, driven by the variables it is given
# synth_cmd(output folder)
synth_cmd = SYNTH_OUT=$(1) gatesyn $(TOOLS_DIR)/synth.tcl

# Equivalence of a netlist with its RTL, driven by the variables it is given
# equivalence_cmd(work folder)
equivalence_cmd = EQUIV_DIR=$(1) bash $(TOOLS_DIR)/equivalence.sh

# Router for the OpenROAD flow
PNR_EXE := $(shell command -v laypnr 2>/dev/null)
