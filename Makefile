# Tattler-TCU build and test entry points.

export TT_ROOT := $(abspath .)
BUILD ?= $(TT_ROOT)/build
FILELIST := $(TT_ROOT)/rtl/tattler_tcu.f
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

MUTANT_UNITS ?=
MUTANT_JOBS ?= 4

.PHONY: all lint lint-verilator lint-slang elab test test-top test-unit model-selftest mutants coverage formal ci help

all: lint elab test

help:
	@echo "targets: lint elab test coverage formal mutants ci | test-long model synth (outside CI)"

ci:
	$(PYTHON) $(TT_ROOT)/scripts/ci.py

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module tattler_tcu $(TT_ROOT)/rtl/lint.vlt -f $(FILELIST)

lint-slang:
	$(SLANG) --top tattler_tcu -Weverything -Werror -f $(FILELIST)

elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -c $(TT_ROOT)/syn/elab.tcl

test:
	status=0; \
	$(PYTHON) $(TT_ROOT)/dv/unit/run_unit.py --build $(BUILD)/unit || status=1; \
	$(PYTHON) $(TT_ROOT)/dv/run_tests.py --build $(BUILD) || status=1; \
	exit $$status

test-top:
	$(PYTHON) $(TT_ROOT)/dv/run_tests.py --build $(BUILD)

test-unit:
	$(PYTHON) $(TT_ROOT)/dv/unit/run_unit.py --build $(BUILD)/unit

mutants:
	$(PYTHON) $(TT_ROOT)/scripts/mutants.py run --build $(BUILD) --jobs $(MUTANT_JOBS) \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))

coverage:
	$(PYTHON) $(TT_ROOT)/scripts/coverage.py --build $(BUILD)/cov

formal:
	$(PYTHON) $(TT_ROOT)/formal/run.py --build $(BUILD)/formal --jobs 3

model-selftest:
	mkdir -p $(BUILD)/model
	$(CC) -O2 -Wall -Wextra -std=c11 -I$(TT_ROOT)/sw/include $(TT_ROOT)/dv/model/tt_model.c \
	  $(TT_ROOT)/dv/model/tt_model_selftest.c -o $(BUILD)/model/tt_model_selftest
	$(BUILD)/model/tt_model_selftest

# SYNTHESIS AND LAYOUT (outside CI)
FLOW_HOME ?= /opt/orfs/flow
SYNTH_DIR ?= $(BUILD)/synth

SYNTH_TOP ?= tattler_tcu
TT_SIZE ?= default
SYNTH_FLOW = cd $(SYNTH_DIR) && TMPDIR=/tmp TERM=xterm $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(TT_ROOT)/syn/config.mk WORK_HOME=$(SYNTH_DIR) DESIGN_NAME=$(SYNTH_TOP) \
  TT_SIZE=$(TT_SIZE)

.PHONY: synth
synth:
	mkdir -p $(SYNTH_DIR)
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) RUN_SCRIPT=$(TT_ROOT)/syn/sta.tcl RUN_LOG_NAME_STEM=1_3_synth_sta run
	$(PYTHON) $(TT_ROOT)/syn/report_synth.py $(SYNTH_DIR) --design $(SYNTH_TOP) --size $(TT_SIZE)

# PROTOCOL MODEL (outside CI)
RUMUR ?= rumur
MODEL_TIMEOUT ?= 300

.PHONY: model
model:
	mkdir -p $(BUILD)/model-check
	$(PYTHON) $(TT_ROOT)/scripts/model_check.py --build $(BUILD)/model-check --timeout $(MODEL_TIMEOUT)

-include $(TT_ROOT)/dv/Makefile.inc
