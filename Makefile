# Jerycho-C2C build

JY_ROOT := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
export JY_ROOT

BUILD_DIR ?= $(JY_ROOT)/build
export BUILD_DIR

PYTHON ?= python3
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 600
# Verilator builds of the benches with the link encryption units take up to about 20 minutes on a loaded machine
COVERAGE_BUILD_TIMEOUT ?= 3600
TESTS ?=
TEST_LIST ?= $(JY_ROOT)/dv/tests/tests.txt

include $(JY_ROOT)/tools/tools.mk

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

RTL_LIST := $(JY_ROOT)/rtl/jy_c2c.f
TOP := jy_c2c

# Shipped builds of the top level, as name:parameters
BUILDS := default: nocache:CACHE_EN=0 nospare:SPARE_LANES=0

# Further lint tops: the host-role link stack, the RAM wrappers at the sizes in use, the FEC
# units until the link stack takes them in, and the link encryption units until the link stack
# takes them in
EXTRA_TOPS := \
  host:jy_c2c_link:Role=jy_pkg::ROLE_HOST \
  ram_replay:jy_ram_1p:Depth=256,Width=528 \
  ram_replay_layout:jy_ram_1p:Depth=64,Width=528 \
  ram_data_bank:jy_ram_1r1w:Depth=32,Width=640 \
  ram_header:jy_ram_1r1w:Depth=128,Width=64 \
  fec_tx:jy_fec_tx \
  fec_rx:jy_fec_rx \
  aes:jy_aes \
  ghash:jy_ghash \
  ide_key:jy_ide_key \
  ide_stream:jy_ide_stream \
  ide_tx:jy_ide_tx \
  ide_rx:jy_ide_rx

# Layout build sizes
LAYOUT_PARAMS := LLRB_DEPTH=64 MEM_TRACKERS=32 CACHE_TRACKERS=32

# Units that still hold only ports
PORT_ONLY_FILES := $(shell sed -e 's/\#.*//' $(JY_ROOT)/lint/port_only.txt)
PORT_ONLY_UNITS := $(basename $(notdir $(PORT_ONLY_FILES)))

# ASAP7 RAM macros that have simulation models
RAM_MACROS := $(filter-out jy_%,$(basename $(notdir $(wildcard $(JY_ROOT)/rtl/common/macros/*.sv))))

VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
VERILATOR_WAIVERS := $(JY_ROOT)/lint/verilator.vlt
SLANG_FLAGS := $(shell sed -e 's/\#.*//' $(JY_ROOT)/lint/slang.flags)

comma := ,
empty :=
space := $(empty) $(empty)
pkg_sep := ::
build_name = $(word 1,$(subst :, ,$(1)))
build_params = $(subst @,$(pkg_sep),$(subst $(comma), ,$(word 2,$(subst :, ,$(subst $(pkg_sep),@,$(1))))))
extra_name = $(word 1,$(subst :, ,$(1)))
extra_top = $(word 2,$(subst :, ,$(1)))
extra_params = $(subst @,$(pkg_sep),$(subst $(comma), ,$(word 3,$(subst :, ,$(subst $(pkg_sep),@,$(1))))))

# Verilator takes no enum names in parameter values
verilator_params = $(addprefix -G,$(subst jy_pkg::ROLE_HOST,1,$(1)))

.PHONY: all lint test elab coverage coverage-all coverage-rank mutants formal model synth pnr format clean check-tools check-port-only check-flow-home

all: lint test elab

check-tools:
	@missing=0; \
	for tool in $(TOOL_PROGRAMS) $(VERILATOR) $(SLANG) $(PYTHON); do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH"; missing=1; }; \
	done; \
	exit $$missing

# Fail when a listed port-only unit has gained logic, so its waivers never hide real findings
check-port-only:
	@status=0; \
	for file in $(PORT_ONLY_FILES); do \
	  if [ ! -f $(JY_ROOT)/$$file ]; then \
	    echo "error: $$file in lint/port_only.txt does not exist"; status=1; \
	  elif grep -qE '^\s*(always|always_ff|always_comb|always_latch|assign)\b' $(JY_ROOT)/$$file; then \
	    echo "error: $$file has logic now, take it off lint/port_only.txt"; status=1; \
	  fi; \
	done; \
	exit $$status

$(BUILD_DIR)/lint/port_only.vlt: $(JY_ROOT)/lint/port_only.txt
	@mkdir -p $(@D)
	@{ echo '`verilator_config'; \
	  for file in $(PORT_ONLY_FILES); do \
	    for rule in UNDRIVEN UNUSEDSIGNAL UNUSEDPARAM; do \
	      echo "lint_off -rule $$rule -file \"*/$$file\""; \
	    done; \
	  done; } > $@

# Lint runs by name, each with its command in lint_cmd_<name>
lint_verilator = $(VERILATOR) --lint-only -Wall $(VERILATOR_WAIVERS) $(BUILD_DIR)/lint/port_only.vlt \
  -f $(RTL_LIST) --top-module $(1) $(call verilator_params,$(2))
lint_slang = $(SLANG) -q $(SLANG_FLAGS) -f $(RTL_LIST) --top $(1) $(addprefix -G ,$(2))
LINT_RUNS := \
  $(foreach build,$(BUILDS), \
    verilator_$(call build_name,$(build)) \
    slang_$(call build_name,$(build))) \
  $(foreach extra,$(EXTRA_TOPS), \
    verilator_$(call extra_name,$(extra)) \
    slang_$(call extra_name,$(extra)))
$(foreach build,$(BUILDS), \
  $(eval lint_cmd_verilator_$(call build_name,$(build)) = \
    $(call lint_verilator,$(TOP),$(call build_params,$(build)))) \
  $(eval lint_cmd_slang_$(call build_name,$(build)) = \
    $(call lint_slang,$(TOP),$(call build_params,$(build)))))
$(foreach extra,$(EXTRA_TOPS), \
  $(eval lint_cmd_verilator_$(call extra_name,$(extra)) = \
    $(call lint_verilator,$(call extra_top,$(extra)),$(call extra_params,$(extra)))) \
  $(eval lint_cmd_slang_$(call extra_name,$(extra)) = \
    $(call lint_slang,$(call extra_top,$(extra)),$(call extra_params,$(extra)))))

# Parallel jobs of a sub-make: JOBS of its own, or the slots of a jobserver it already runs under
sub_make_jobs = $(if $(findstring --jobserver,$(MAKEFLAGS)),,-j $(JOBS))

# The runs are independent, so they go side by side; a run passes only with its .ok file
lint: check-port-only $(BUILD_DIR)/lint/port_only.vlt
	@rm -f $(BUILD_DIR)/lint/*.ok
	@$(MAKE) --no-print-directory -k $(sub_make_jobs) --output-sync=target \
	  $(addprefix lint-run-,$(LINT_RUNS)) || true
	@failed=0; \
	for name in $(LINT_RUNS); do \
	  [ -f $(BUILD_DIR)/lint/$$name.ok ] || failed=$$((failed + 1)); \
	done; \
	if [ $$failed -ne 0 ]; then echo "lint: $$failed of $(words $(LINT_RUNS)) runs FAILED"; exit 1; fi; \
	echo "lint: all clean"

lint-run-%:
	@log=$(BUILD_DIR)/lint/$*.log; \
	start=$$(date +%s); \
	if $(or $(strip $(lint_cmd_$*)),false) > $$log 2>&1; then \
	  touch $(BUILD_DIR)/lint/$*.ok; echo "lint: $* clean in $$(( $$(date +%s) - start )) s"; \
	else \
	  cat $$log; echo "lint: $* FAILED"; \
	fi

# Tests that take longest, started first where build/tests holds no times of an earlier run
SLOW_TESTS := ^(c2c_align_errors.*|c2c_reports_retrain_errors)$$

test:
	@mkdir -p $(BUILD_DIR)/tests
	@$(PYTHON) $(JY_ROOT)/dv/run_tests.py \
	  --sim-cmd '$(SIM_TEST_CMD)' \
	  --model-build-cmd '$(SIM_MODEL_BUILD_CMD)' \
	  --model-load '$(SIM_MODEL_LOAD)' \
	  --error-pattern '$(SIM_ERROR_PATTERN)' \
	  --tests $(TEST_LIST) \
	  --known $(JY_ROOT)/dv/tests/known_issues.txt \
	  --build $(BUILD_DIR)/tests \
	  --jobs $(JOBS) \
	  --timeout $(TEST_TIMEOUT) \
	  --first '$(SLOW_TESTS)' \
	  $(if $(TESTS),--only '$(TESTS)')

# Line, branch and cover-point coverage of the RTL under Verilator: the ranked test set in CI,
# every test with coverage-all
COVERAGE_SET ?= $(JY_ROOT)/dv/coverage/tests.txt
coverage_cmd = $(PYTHON) $(JY_ROOT)/dv/coverage/run_coverage.py \
  --tests $(JY_ROOT)/dv/tests/tests.txt \
  --known $(JY_ROOT)/dv/tests/known_issues.txt \
  --exclusions $(JY_ROOT)/dv/coverage/exclusions.txt \
  --cover-points $(JY_ROOT)/dv/coverage/cover_points.txt \
  --build $(1) \
  --jobs $(JOBS) \
  --timeout $(TEST_TIMEOUT) \
  --build-timeout $(COVERAGE_BUILD_TIMEOUT) \
  --verilator $(VERILATOR) \
  $(if $(2),--set $(2)) \
  $(if $(TESTS),--only '$(TESTS)')

coverage:
	@mkdir -p $(BUILD_DIR)/coverage
	@$(call coverage_cmd,$(BUILD_DIR)/coverage,$(COVERAGE_SET))

coverage-all:
	@mkdir -p $(BUILD_DIR)/coverage-all
	@$(call coverage_cmd,$(BUILD_DIR)/coverage-all,)

# Choose the coverage test set again from the last coverage-all run
coverage-rank:
	@$(PYTHON) $(JY_ROOT)/dv/coverage/rank.py \
	  --tests $(JY_ROOT)/dv/tests/tests.txt \
	  --cover-points $(JY_ROOT)/dv/coverage/cover_points.txt \
	  --build $(BUILD_DIR)/coverage-all \
	  --out $(JY_ROOT)/dv/coverage/tests.txt

# Mutants of the units in dv/mutants/units_in_ci.txt, each run on a copy of the tree
mutants:
	@mkdir -p $(BUILD_DIR)/mutants
	@$(PYTHON) $(JY_ROOT)/dv/mutants/run.py \
	  --sim-cmd '$(SIM_TEST_CMD)' \
	  --error-pattern '$(SIM_ERROR_PATTERN)' \
	  --check-error-pattern '$(SIM_CHECK_ERROR_PATTERN)' \
	  --build-error-pattern '$(SIM_BUILD_ERROR_PATTERN)' \
	  --table $(JY_ROOT)/dv/mutants/mutants.tsv \
	  --units $(JY_ROOT)/dv/mutants/units_in_ci.txt \
	  --tests $(JY_ROOT)/dv/tests/tests.txt \
	  --build $(BUILD_DIR)/mutants \
	  --jobs $(JOBS) \
	  --timeout $(TEST_TIMEOUT) \
	  $(if $(MUTANTS),--only '$(MUTANTS)') \
	  $(if $(MUTANTS_UPDATE),--update)

# Synthesis lint of every build; a warning that matches ELAB_ERROR_PATTERN fails it too
elab: check-port-only
	@if [ -z '$(ELAB_ERROR_PATTERN)' ]; then echo "error: ELAB_ERROR_PATTERN is not set"; exit 1; fi
	@mkdir -p $(BUILD_DIR)/elab
	@status=0; \
	run() { \
	  local name=$$1; shift; \
	  local log=$(BUILD_DIR)/elab/$$name.log; \
	  echo "elab: $$name"; \
	  if ! "$$@" > $$log 2>&1; then \
	    cat $$log; echo "elab: $$name FAILED"; status=1; \
	  elif grep -E '$(ELAB_ERROR_PATTERN)' $$log; then \
	    echo "elab: $$name FAILED (findings above, see $$log)"; status=1; \
	  fi; \
	}; \
	$(foreach build,$(BUILDS), \
	  run $(call build_name,$(build)) $(call elab_cmd,$(TOP),$(call build_params,$(build)),$(PORT_ONLY_UNITS) $(RAM_MACROS),$(RTL_LIST)); ) \
	$(foreach extra,$(EXTRA_TOPS), \
	  run $(call extra_name,$(extra)) $(call elab_cmd,$(call extra_top,$(extra)),$(call extra_params,$(extra)),$(PORT_ONLY_UNITS) $(RAM_MACROS),$(RTL_LIST)); ) \
	if [ $$status -eq 0 ]; then echo "elab: no findings"; fi; \
	exit $$status

# Formal proofs: every task of the SymbiYosys jobs in formal/, each as its own run, passing
# only on PASS
SBY ?= sby
FORMAL_TIMEOUT ?= 1800
FORMAL_JOBS := $(basename $(notdir $(wildcard $(JY_ROOT)/formal/*.sby)))
# The longest proofs start first (the four-port receive queue takes about twelve minutes)
FORMAL_FIRST := jy_rxq@ports4 jy_rxq@ports2

formal:
	@command -v $(SBY) > /dev/null || { echo "error: $(SBY) is not on PATH"; exit 1; }
	@mkdir -p $(BUILD_DIR)/formal
	@rm -f $(BUILD_DIR)/formal/*.ok
	@tasks=; \
	for job in $(FORMAL_JOBS); do \
	  names=$$(cd $(JY_ROOT)/formal && $(SBY) --dumptasks $$job.sby) || { echo "formal: $$job lists no tasks"; exit 1; }; \
	  if [ -z "$$names" ]; then tasks="$$tasks $$job"; fi; \
	  for name in $$names; do tasks="$$tasks $$job@$$name"; done; \
	done; \
	tasks="$$(for task in $(FORMAL_FIRST); do case " $$tasks " in *" $$task "*) echo $$task;; esac; done) \
	  $$(for task in $$tasks; do case " $(FORMAL_FIRST) " in *" $$task "*) ;; *) echo $$task;; esac; done)"; \
	echo "formal: $$(echo $$tasks | wc -w) tasks"; \
	$(MAKE) --no-print-directory -k $(sub_make_jobs) --output-sync=target \
	  $$(for task in $$tasks; do echo formal-task-$$task; done) || true; \
	failed=0; \
	for task in $$tasks; do [ -f $(BUILD_DIR)/formal/$$task.ok ] || failed=$$((failed + 1)); done; \
	if [ $$failed -ne 0 ]; then echo "formal: $$failed of $$(echo $$tasks | wc -w) tasks FAILED"; exit 1; fi; \
	echo "formal: all proofs pass"

formal_job = $(word 1,$(subst @, ,$(1)))
formal_task = $(word 2,$(subst @, ,$(1)))

formal-task-%:
	@log=$(BUILD_DIR)/formal/$*.log; \
	(cd $(JY_ROOT)/formal && timeout $(FORMAL_TIMEOUT) $(SBY) -f -j 1 \
	  --prefix $(BUILD_DIR)/formal/$* $(call formal_job,$*).sby $(call formal_task,$*)) \
	  > $$log 2>&1; \
	rc=$$?; \
	seconds=$$(sed -n 's/^SBY .* summary: Elapsed clock time .*(\([0-9]*\))$$/\1/p' $$log | tail -n 1); \
	verdict=$$(sed -n 's/^SBY .* DONE (\([A-Z]*\).*/\1/p' $$log | tail -n 1); \
	if [ $$rc -eq 0 ] && [ "$$verdict" = PASS ] && ! grep -q ' DONE (\(FAIL\|ERROR\|UNKNOWN\|TIMEOUT\)' $$log; then \
	  touch $(BUILD_DIR)/formal/$*.ok; \
	  echo "formal: $(subst @, ,$*) PASS $${seconds:-?} s"; \
	else \
	  echo "formal: $(subst @, ,$*) FAILED: $${verdict:-no verdict}, exit code $$rc (see $$log)"; \
	fi

model:
	@if [ ! -f $(JY_ROOT)/model/run.sh ]; then echo "error: model/run.sh is missing"; exit 1; fi
	mkdir -p $(BUILD_DIR)/model
	MODEL_BUILD=$(BUILD_DIR)/model bash $(JY_ROOT)/model/run.sh

# ASAP7 libraries at the slow corner, macros last
ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
ASAP7_SLOW_LIBS = $(addprefix $(ASAP7_DIR)/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_MACRO_LIBS = $(foreach macro,$(RAM_MACROS),$(ASAP7_DIR)/lib/NLDM/$(macro).lib)
ASAP7_LEFS = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
  $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(foreach macro,$(RAM_MACROS),$(ASAP7_DIR)/lef/$(macro).lef)
ASAP7_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Late derate on synthesis's own estimate of the layout, as margin. The clock, uncertainty and
# port budgets of syn/jy_c2c.sdc are unchanged; doc/timing.rst gives the reason.
SYNTH_DERATE ?= 0.10

# synth_run(output folder, parameters, threads)
synth_run = \
  SYNTH_TOP='$(TOP)' \
  SYNTH_FILELIST='$(RTL_LIST)' \
  SYNTH_PARAMS='$(2)' \
  SYNTH_BLACKBOXES='$(RAM_MACROS)' \
  SYNTH_LIBS='$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)' \
  SYNTH_LEFS='$(ASAP7_LEFS)' \
  SYNTH_DONT_USE='$(ASAP7_DONT_USE)' \
  SYNTH_SDC='$(JY_ROOT)/syn/jy_c2c.sdc' \
  SYNTH_DERATE='$(SYNTH_DERATE)' \
  SYNTH_THREADS='$(or $(3),$(JOBS))' \
  $(call synth_cmd,$(1))

# equivalence_run(work folder, netlist, golden netlist or the RTL if empty, threads)
# The proof against the RTL runs without the checker's rule on pulses at clocks and clears, which
# refuses the register that the functional reset starts from; doc/layout.rst gives the reason.
equivalence_run = \
  EQUIV_TOP='$(TOP)' \
  EQUIV_FILELIST='$(RTL_LIST)' \
  EQUIV_GOLDEN='$(3)' \
  EQUIV_PARAMS='$(LAYOUT_PARAMS)' \
  EQUIV_BLACKBOXES='$(RAM_MACROS)' \
  EQUIV_LIBS='$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)' \
  EQUIV_NETLIST='$(2)' \
  EQUIV_CLOCK=clk_i \
  EQUIV_RESET='por_rst_ni=0 rst_ni=0' \
  EQUIV_RESET_CYCLES=4 \
  EQUIV_CONTROL_RULE=off \
  EQUIV_THREADS='$(4)' \
  EQUIV_WALL_S='$(PNR_TIMEOUT)' \
  $(call equivalence_cmd,$(1))

check-flow-home:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -d "$(ASAP7_DIR)" ]; then \
	  echo "error: FLOW_HOME must name an OpenROAD-flow-scripts flow folder with the asap7 platform"; \
	  exit 1; \
	fi

synth: check-flow-home
	@mkdir -p $(BUILD_DIR)/synth
	$(call synth_run,$(BUILD_DIR)/synth,) 2>&1 | tee $(BUILD_DIR)/synth/synth.log
	@echo "synth: area"; cat $(BUILD_DIR)/synth/area.rpt
	@echo "synth: worst and total negative slack"; cat $(BUILD_DIR)/synth/wns.rpt $(BUILD_DIR)/synth/tns.rpt

# Layout build: synthesis, the OpenROAD flow one stage at a time, the equivalence checks (RTL
# against the synthesized netlist while layout runs, then the synthesized against the routed
# netlist), the gate-level runs of the synthesized netlist, and the figures of all of them.
# PNR_STEPS runs a part of these on the results of an earlier run in build/pnr.
PNR_DIR = $(BUILD_DIR)/pnr
PNR_CORES ?= 4
PNR_STEPS ?= synthesis layout equivalence_rtl equivalence_layout gates
PNR_NETLIST = $(PNR_DIR)/synth/$(TOP).v
PNR_GATES_NETLIST = $(PNR_DIR)/gates/$(TOP)_gates.v
PNR_EQUIV_DIR = $(PNR_DIR)/equivalence
PNR_RESULTS = $(PNR_DIR)/flow/results/asap7/$(TOP)/base
PNR_REPORTS = $(PNR_DIR)/flow/reports/asap7/$(TOP)/base
PNR_TIMEOUT ?= 3600
# The proof against the RTL takes 2 threads beside layout, and all of them alone
PNR_RTL_THREADS = $(if $(filter layout,$(PNR_STEPS)),2,$(PNR_CORES))
PNR_FLOW = env -u MAKEFLAGS $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(JY_ROOT)/syn/config.mk \
  WORK_HOME=$(PNR_DIR)/flow \
  OPENROAD_EXE=$(PNR_EXE) \
  SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
  RAM_MACROS='$(RAM_MACROS)' \
  NUM_CORES=$(PNR_CORES)

# The flow's synthesis stage only takes in the netlist; later calls name its outputs as done,
# since the flow would otherwise redo every stage
PNR_KEEP_NETLIST = -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

pnr: check-flow-home
	@if [ -z "$(PNR_EXE)" ]; then echo "error: the router is not on PATH"; exit 1; fi
	@case " $(PNR_STEPS) " in *" synthesis "*) rm -rf $(PNR_DIR);; esac
	@mkdir -p $(PNR_DIR)/synth $(PNR_DIR)/gates $(PNR_DIR)/steps $(PNR_EQUIV_DIR)
	@wants() { case " $(PNR_STEPS) " in *" $$1 "*) return 0;; esac; return 1; }; \
	step() { \
	  local name=$$1; shift; \
	  local start=$$(date +%s); \
	  rm -f $(PNR_DIR)/steps/$$name; \
	  echo "pnr: $$name started at $$(date -u +%H:%M:%S)"; \
	  "$$@" > $(PNR_DIR)/$$name.log 2>&1; \
	  local result=$$?; \
	  local seconds=$$(( $$(date +%s) - start )); \
	  echo "$$result $$seconds" > $(PNR_DIR)/steps/$$name; \
	  echo "pnr: $$name ended with status $$result after $$seconds s (log $(PNR_DIR)/$$name.log)"; \
	  return $$result; \
	}; \
	synthesized=1; \
	if wants synthesis; then \
	  step synthesis env SYNTH_STAGES=$(PNR_EQUIV_DIR)/rtl/in/stages \
	    $(call synth_run,$(PNR_DIR)/synth,$(LAYOUT_PARAMS),$(PNR_CORES)) || synthesized=0; \
	fi; \
	if [ $$synthesized -eq 1 ]; then \
	  rtl_proof=; \
	  if wants equivalence_rtl; then \
	    step equivalence_rtl env $(call equivalence_run,$(PNR_EQUIV_DIR)/rtl,$(PNR_NETLIST),,$(PNR_RTL_THREADS)) & \
	    rtl_proof=$$!; \
	  fi; \
	  layout=0; \
	  if wants layout; then \
	    step netlist $(PNR_FLOW) synth || layout=1; \
	    for stage in floorplan place cts route finish; do \
	      [ $$layout -eq 0 ] || break; \
	      step $$stage $(PNR_FLOW) $(PNR_KEEP_NETLIST) $$stage || layout=1; \
	    done; \
	  fi; \
	  if [ -n "$$rtl_proof" ]; then wait $$rtl_proof; fi; \
	  if wants equivalence_layout && [ $$layout -eq 0 ]; then \
	    step equivalence_layout env \
	      $(call equivalence_run,$(PNR_EQUIV_DIR)/layout,$(PNR_RESULTS)/6_final.v,$(PNR_NETLIST),$(PNR_CORES)); \
	  fi; \
	  if wants gates; then \
	    sed '0,/^module $(TOP)(/s//module $(TOP)_gates(/' $(PNR_NETLIST) > $(PNR_GATES_NETLIST); \
	    step gates env JY_GATES_NETLIST=$(PNR_GATES_NETLIST) $(PYTHON) $(JY_ROOT)/dv/run_tests.py \
	      --sim-cmd '$(GATE_SIM_TEST_CMD)' \
	      --error-pattern '$(SIM_ERROR_PATTERN)' \
	      --tests $(JY_ROOT)/dv/tests/gate_tests.txt \
	      --known $(JY_ROOT)/dv/tests/known_issues.txt \
	      --build $(PNR_DIR)/gates \
	      --jobs 2 \
	      --timeout $(PNR_TIMEOUT); \
	    cp $(PNR_DIR)/gates.log $(PNR_DIR)/gates/results.txt; \
	  fi; \
	fi; \
	$(PYTHON) $(JY_ROOT)/syn/pnr_report.py \
	  --dir $(PNR_DIR) \
	  --reports $(PNR_REPORTS) \
	  --results $(PNR_RESULTS) \
	  --netlist $(PNR_NETLIST) \
	  --macros '$(subst $(space),|,$(strip $(RAM_MACROS)))' \
	  --gate-tests $(JY_ROOT)/dv/tests/gate_tests.txt

format:
	$(VERIBLE_FORMAT) --flagfile=$(JY_ROOT)/.verible-format --inplace \
	  $$(git -C $(JY_ROOT) ls-files --cached --others --exclude-standard -- '*.sv' '*.svh' | sed 's|^|$(JY_ROOT)/|')

clean:
	rm -rf $(BUILD_DIR)
