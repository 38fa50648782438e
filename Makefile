SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build
FILELIST ?= rtl/tnb.f
# Concurrent forms of the formal properties, bound into the units of every simulation build
SIM_PROPS ?= dv/formal/props.f
TOPLEVEL ?= tnb_top
TESTS ?= dv/tests
KNOWN_ISSUES ?= dv/known_issues.txt
PYTHON ?= python3
JOBS ?= 2
TEST_JOBS ?= 2
TEST_TIMEOUT ?= 900
SEED ?= carnival
WAVES ?= 0
# Not named COVERAGE, which cocotb takes as a request for coverage of the Python code
SIM_COVERAGE ?= 1

# The virtual environment made by .ci/run is used when it is there
ifneq ($(wildcard build/venv/bin/python3),)
export VIRTUAL_ENV := $(abspath build/venv)
export PATH := $(VIRTUAL_ENV)/bin:$(PATH)
endif

comma := ,
empty :=
space := $(empty) $(empty)
list_files = $(shell sed -e 's://.*$$::' -e '/^[[:space:]]*[-+]/d' $(1) 2>/dev/null)

.PHONY: help lint elab build test model mutants clean summary coverage coverage-check

help:
	@echo "make -k lint elab formal mutants test coverage    CI checks"
	@echo "make test MODULE=test_x [TESTCASE=name] [WAVES=1]"
	@echo "make coverage    after make test, or after it on the same command line"
	@echo "make formal | model | synth | synth-timing | pnr | mutants [MUTANTS='m01 m02'] | clean"
	@echo "make pnr-report | gate-x [GATE_STAGE=synth] | gate-x-top | gate-top    after make pnr or make synth"

# LINT
# slang runs with every warning enabled except these:
#   sign-compare, sign-conversion, arith-op-mismatch   a size cast of an integer parameter
#                      (COUNT_W'(DEPTH)) stays signed for slang, and Verilator -Wall checks the widths
#   useless-cast       casts that pin modular pointer arithmetic to the pointer width are written on
#                      purpose, and are no-ops where the operands already have that width
#   packed-array-conv  the header type is a packed array of the same 128 bits as the stream slice
#   unused-but-set-variable   slang does not count a read in an assertion as a use, and Verilator
#                      -Wall reports unused signals on the same sources
#   --suppress-warnings on the macro black boxes, which have ports and no body
SLANG_FLAGS := -q --error-limit=0 -Weverything -Werror -Wno-sign-compare -Wno-sign-conversion \
	-Wno-arith-op-mismatch -Wno-useless-cast -Wno-packed-array-conv -Wno-unused-but-set-variable \
	--suppress-warnings syn/tnb_macros_bb.sv
VERILATOR_LINT_FLAGS := --lint-only --quiet -Wall dv/lint.vlt
LINT_SIM := -f $(FILELIST)
LINT_SYNTHESIS := -DTNB_ASAP7_MACROS syn/tnb_macros_bb.sv -f $(FILELIST)

# Parameters of the top for lint and elab, pairs of name and value as in PNR_PARAMS_<unit>, for
# example make lint elab TOPLEVEL=tnb_ord TOP_PARAMS='$(PNR_PARAMS_tnb_ord)'
TOP_PARAMS ?=
TOP_PARAM_PAIRS = $(if $(strip $(TOP_PARAMS)),$(shell printf '%s=%s ' $(TOP_PARAMS)))
VERILATOR_PARAM_FLAGS = $(addprefix -G,$(TOP_PARAM_PAIRS))
SLANG_PARAM_FLAGS = $(foreach pair,$(TOP_PARAM_PAIRS),-G $(pair))
# A unit linted alone leaves the other modules and most package items unused, which the lint
# of tnb_top checks
UNIT_LINT_VLT := $(BUILD)/lint/unit.vlt
VERILATOR_UNIT_FLAGS = $(if $(filter-out tnb_top,$(TOPLEVEL)),$(UNIT_LINT_VLT))
SLANG_UNIT_FLAGS = $(if $(filter-out tnb_top,$(TOPLEVEL)),-Wno-unused-def \
	-Wno-unused-package-parameter -Wno-unused-package-typedef -Wno-unused-package-subroutine)

lint:
	@mkdir -p $(BUILD)/lint $(BUILD)/status
	@rm -f $(BUILD)/status/lint
	@printf '`verilator_config\nlint_off -rule UNUSEDPARAM -file "*rtl/*_pkg.sv"\n' > $(UNIT_LINT_VLT)
	@status=passed; \
	for build in sim synthesis; do \
	  if [ $$build = sim ]; then sources="$(LINT_SIM)"; else sources="$(LINT_SYNTHESIS)"; fi; \
	  for tool in verilator slang; do \
	    log=$(BUILD)/lint/$$tool-$$build.log; \
	    if [ $$tool = verilator ]; then \
	      command="verilator $(VERILATOR_LINT_FLAGS) $$sources --top-module $(TOPLEVEL) $(VERILATOR_UNIT_FLAGS) $(VERILATOR_PARAM_FLAGS)"; \
	    else \
	      command="slang $(SLANG_FLAGS) $$sources --top $(TOPLEVEL) $(SLANG_UNIT_FLAGS) $(SLANG_PARAM_FLAGS)"; \
	    fi; \
	    if $$command > $$log 2>&1; then \
	      echo "lint $$tool $$build: passed"; \
	    else \
	      echo "lint $$tool $$build: FAILED ($$log)"; cat $$log; status=failed; \
	    fi; \
	  done; \
	done; \
	echo $$status > $(BUILD)/status/lint; \
	[ $$status = passed ]

# ELABORATION
ELAB_SIM := -f $(FILELIST)
ELAB_SYNTHESIS := -D TNB_ASAP7_MACROS syn/tnb_macros_bb.sv -f $(FILELIST)

elab:
	@mkdir -p $(BUILD)/elab $(BUILD)/status
	@rm -f $(BUILD)/status/elab
	@status=passed; \
	for build in sim synthesis; do \
	  if [ $$build = sim ]; then sources="$(ELAB_SIM)"; else sources="$(ELAB_SYNTHESIS)"; fi; \
	  if ! TMPDIR=/tmp ELAB_TOP=$(TOPLEVEL) ELAB_NAME=$$build ELAB_OUT=$(BUILD)/elab/$$build \
	      ELAB_ARGS="$$sources $(SLANG_PARAM_FLAGS)" yosys -q -l $(BUILD)/elab/$$build.log -c syn/elab.tcl; then \
	    echo "elab $$build: FAILED ($(BUILD)/elab/$$build.log)"; status=failed; \
	  fi; \
	done; \
	echo $$status > $(BUILD)/status/elab; \
	[ $$status = passed ]

# TEST GROUPS
# A group is one Verilator build: a toplevel, a file list and the test modules run on it.
# The top group takes every dv/tests/test_*.py that no other group claims. A unit testbench
# is added as a group with GROUPS += name and its own name_TOPLEVEL, name_FILELIST, name_MODULES
# and name_DIR, and may add name_SOURCES (testbench files after the file list) and name_FLAGS.
GROUPS := top
GROUPS += npt
npt_TOPLEVEL := tnb_npt
npt_FILELIST := $(FILELIST)
npt_MODULES := test_npt
npt_DIR := $(BUILD)/sim_npt
# A reduced unit is built with its sizes as Verilator options, for example
# NPT_PARAMS='-GTAGS=32 -GTAG_W=5 -GSHORT_TAGS=8', and the testbench reads them from the design
NPT_PARAMS ?=
npt_FLAGS := $(NPT_PARAMS)
# The timer wheel runs tens of millions of cycles, so its clock is generated in the testbench
# module rather than by cocotb
GROUPS += wheel
wheel_TOPLEVEL := tnb_npt_wheel_tb
wheel_FILELIST := $(FILELIST)
wheel_SOURCES := dv/tb/tnb_npt_wheel_tb.sv
wheel_FLAGS := --timing
wheel_MODULES := test_wheel
wheel_DIR := $(BUILD)/sim_wheel
# The 50 ms completion timeout test spends about 32 million cycles with nothing moving. With
# FREE_CLOCK=1 its module runs on a wrapper that clocks the bridge itself through those waits, so no
# Python runs per cycle there. CI never sets it. The model is compiled with -O2, which takes about
# 15 minutes and runs those cycles about a fifth faster than the default -Os.
ifeq ($(FREE_CLOCK),1)
GROUPS += free_clock
free_clock_TOPLEVEL := tnb_top_free_clock_tb
free_clock_FILELIST := $(FILELIST)
free_clock_SOURCES := dv/tb/tnb_top_free_clock_tb.vlt dv/tb/tnb_top_free_clock_tb.sv
free_clock_FLAGS := --timing --no-public-flat-rw -MAKEFLAGS OPT_FAST=-O2
free_clock_MODULES := test_read_timeout
free_clock_DIR := $(BUILD)/sim_free_clock
endif
top_TOPLEVEL := $(TOPLEVEL)
top_FILELIST := $(FILELIST)
top_DIR := $(BUILD)/sim
top_COVER := dv/coverage/tnb_cover.f
top_MODULES = $(filter-out $(foreach group,$(filter-out top,$(GROUPS)),$($(group)_MODULES)),$(ALL_MODULES))

ALL_MODULES := $(sort $(basename $(notdir $(wildcard $(TESTS)/test_*.py))))
SELECTED := $(if $(MODULE),$(subst $(comma),$(space),$(MODULE)),$(ALL_MODULES))
UNKNOWN_MODULES := $(filter-out $(ALL_MODULES),$(SELECTED))
RESULTS := $(BUILD)/results
CHECKS := $(filter lint elab formal mutants coverage,$(MAKECMDGOALS))

# cocotb locations, looked up once and only when a test is built
COCOTB_SHARE = $(eval COCOTB_SHARE := $(shell cocotb-config --share 2> /dev/null))$(COCOTB_SHARE)
COCOTB_LIB = $(eval COCOTB_LIB := $(shell cocotb-config --lib-dir 2> /dev/null))$(COCOTB_LIB)
LIBPYTHON = $(eval LIBPYTHON := $(shell cocotb-config --libpython 2> /dev/null))$(LIBPYTHON)

# Warnings are not fatal here because lint fails on every one of them for the same sources
SIM_FLAGS = --cc --exe --build -j $(JOBS) --quiet --assert --x-initial unique --x-assign unique \
	-Wno-fatal dv/lint.vlt --vpi --public-flat-rw --prefix Vtop -o Vtop -DCOCOTB_SIM=1 \
	--timescale 1ns/1ps -LDFLAGS "-Wl,-rpath,$(COCOTB_LIB) -L$(COCOTB_LIB) -lcocotbvpi_verilator" \
	$(if $(filter 1,$(WAVES)),--trace-fst --trace-structs) \
	$(if $(filter 1,$(SIM_COVERAGE)),--coverage-line --coverage-user)

# Seed number from the seed name and the module, so each module starts from its own random
# state and every run repeats it
seed_of = $(shell printf '%s' '$(SEED):$(1)' | cksum | awk '{ print $$1 % 2147483647 + 1 }')

define group_rules
$(1)_RUN := $$(filter $$(SELECTED),$$($(1)_MODULES))
$(1)_BINARY := $$($(1)_DIR)/Vtop
$(1)_LISTS := $$($(1)_FILELIST) $$(SIM_PROPS) $$(if $$(filter 1,$$(SIM_COVERAGE)),$$($(1)_COVER))

$$($(1)_DIR)/flags.txt: FORCE
	@mkdir -p $$(@D)
	@echo '$$(SIM_FLAGS) $$($(1)_LISTS) $$($(1)_TOPLEVEL)$$(if $$($(1)_FLAGS)$$($(1)_SOURCES), $$($(1)_FLAGS) $$($(1)_SOURCES))' \
	  | cmp -s - $$@ \
	  || echo '$$(SIM_FLAGS) $$($(1)_LISTS) $$($(1)_TOPLEVEL)$$(if $$($(1)_FLAGS)$$($(1)_SOURCES), $$($(1)_FLAGS) $$($(1)_SOURCES))' > $$@

$$($(1)_BINARY): $$($(1)_LISTS) $$(foreach list,$$($(1)_LISTS),$$(call list_files,$$(list))) $$($(1)_SOURCES) dv/lint.vlt $$($(1)_DIR)/flags.txt
	@command -v cocotb-config > /dev/null || { echo "cocotb is not installed (pip install -r dv/requirements.txt)"; exit 1; }
	@echo "build $(1): $$($(1)_TOPLEVEL) from $$($(1)_FILELIST)"
	@verilator $$(SIM_FLAGS) $$($(1)_FLAGS) -Mdir $$($(1)_DIR) $$(addprefix -f ,$$($(1)_LISTS)) $$($(1)_SOURCES) \
	  --top-module $$($(1)_TOPLEVEL) \
	  $$(COCOTB_SHARE)/lib/verilator/verilator.cpp > $$($(1)_DIR)/build.log 2>&1 \
	  || { tail -n 40 $$($(1)_DIR)/build.log; echo "build $(1): FAILED ($$($(1)_DIR)/build.log)"; exit 1; }

.PHONY: $$(addprefix run-,$$($(1)_RUN))

$$(addprefix run-,$$($(1)_RUN)): run-%: $$($(1)_BINARY)
	@rm -rf $$(RESULTS)/$$*.xml $$(RESULTS)/$$*.exit $$(RESULTS)/$$*
	@mkdir -p $$(RESULTS)/$$*
	@echo "run $$*"
	@cd $$(RESULTS)/$$* && seed=$$(call seed_of,$$*) && \
	  MODULE=$$* TESTCASE=$$(TESTCASE) TOPLEVEL=$$($(1)_TOPLEVEL) TOPLEVEL_LANG=verilog \
	  COCOTB_RESULTS_FILE=$$(abspath $$(RESULTS))/$$*.xml RANDOM_SEED=$$$$seed \
	  PYTHONPYCACHEPREFIX=$$(abspath $$(BUILD))/pycache \
	  LIBPYTHON_LOC=$$(LIBPYTHON) PYTHONPATH=$$(abspath $$(TESTS)):$$(abspath dv)$$(if $$(PYTHONPATH),:$$(PYTHONPATH)) \
	  timeout -k 10 $$(TEST_TIMEOUT) $$(abspath $$<) +verilator+seed+$$$$seed +verilator+rand+reset+2 \
	    $$(if $$(filter 1,$$(SIM_COVERAGE)),+verilator+coverage+file+$$(abspath $$(RESULTS))/$$*/coverage.dat) \
	    $$(if $$(filter 1,$$(WAVES)),--trace --trace-file $$*.fst) > $$(abspath $$(RESULTS))/$$*.log 2>&1 \
	  || { status=$$$$?; echo $$$$status > $$(abspath $$(RESULTS))/$$*.exit; \
	       if [ $$$$status = 124 ]; then echo "run $$*: time-out after $$(TEST_TIMEOUT) s"; \
	       else echo "run $$*: simulator exit status $$$$status"; fi; }
endef

$(foreach group,$(GROUPS),$(eval $(call group_rules,$(group))))

# The longest modules start first, so that none of them is left running alone at the end
LONG_MODULES := test_cont_timing_sweep test_cont_answer_sweep test_read_perf test_npt test_read_timeout test_perf test_reads test_errors test_posted
RUN_MODULES := $(foreach group,$(GROUPS),$($(group)_RUN))
RUNS := $(addprefix run-,$(filter $(RUN_MODULES),$(LONG_MODULES)) $(filter-out $(LONG_MODULES),$(RUN_MODULES)))

# Simulators of the selected modules, built without running them
build: $(foreach group,$(GROUPS),$(if $($(group)_RUN),$($(group)_BINARY)))

ifneq ($(UNKNOWN_MODULES),)
$(error no test module named $(UNKNOWN_MODULES) in $(TESTS))
endif

# Modules run TEST_JOBS at a time, each in its own simulator process
.PHONY: runs
runs: build
	$(if $(RUNS),@$(MAKE) --no-print-directory -j $(TEST_JOBS) $(RUNS))

test: runs
	$(if $(filter coverage,$(CHECKS)),-@$(MAKE) --no-print-directory coverage-check)
	@$(PYTHON) dv/results.py --results $(RESULTS) --tests $(TESTS) --known $(KNOWN_ISSUES) \
	  --status $(BUILD)/status --checks "$(CHECKS)" --testcase "$(TESTCASE)" --modules "$(SELECTED)"

# Summary of what has run so far, for when make stopped before the test summary
summary:
	@$(PYTHON) dv/results.py --results $(RESULTS) --tests $(TESTS) --known $(KNOWN_ISSUES) \
	  --status $(BUILD)/status --checks "$(CHECKS)" --modules "$(ALL_MODULES)"

# COVERAGE
# Line and branch figures over rtl/ and the test plan's cover points, from the data file each
# module run leaves in its results folder. With test on the same command line the check runs
# after the simulations and before the summary.
COVERAGE_THRESHOLD := 90

coverage: $(if $(filter test,$(MAKECMDGOALS)),test,coverage-check)
	@:

coverage-check:
	@rm -f $(BUILD)/status/coverage
	@$(PYTHON) dv/coverage/check.py --results $(RESULTS) --modules "$(SELECTED)" --out $(BUILD)/coverage \
	  --status $(BUILD)/status/coverage --threshold $(COVERAGE_THRESHOLD) \
	  --exclusions dv/coverage/exclusions.txt --plan dv/coverage/cover_points.txt

FORCE:

# MODEL
ifneq ($(wildcard dv/model/model.mk),)
include dv/model/model.mk
else
model:
	@echo "model: dv/model/model.mk is missing, so there is no model to run"; exit 1
endif

# SYNTHESIS AND LAYOUT
include syn/synth.mk
include dv/gate/gate.mk

# FORMAL
include dv/formal/formal.mk

# MUTANTS
MUTANT_JOBS ?= 2

mutants:
	@mkdir -p $(BUILD)/status
	@rm -f $(BUILD)/status/mutants
	@$(PYTHON) dv/mutants/run.py --work $(BUILD)/mutants --jobs $(MUTANT_JOBS) \
	  --status $(BUILD)/status/mutants $(MUTANTS)

clean:
	rm -rf $(foreach group,$(GROUPS),$($(group)_DIR)) $(BUILD)/results $(BUILD)/lint $(BUILD)/elab $(BUILD)/status $(BUILD)/mutants $(BUILD)/syn $(BUILD)/coverage $(BUILD)/formal
