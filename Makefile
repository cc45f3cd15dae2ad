# Tattler-TCU build and test entry points.

export TT_ROOT := $(abspath .)
BUILD ?= $(TT_ROOT)/build
FILELIST := $(TT_ROOT)/rtl/tattler_tcu.f
CALO_FILELIST := $(TT_ROOT)/rtl/tattler_calo.f
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

MUTANT_UNITS ?=
MUTANT_IDS ?=
MUTANT_JOBS ?= 4
TEST_JOBS ?=
FORMAL_JOBS ?= 3
CI_JOBS ?=

.PHONY: all lint lint-verilator lint-slang elab test test-top test-unit test-calo model-selftest mutants coverage formal ci help

all: lint elab test

help:
	@echo "targets: lint elab test coverage formal mutants model-selftest ci | test-long model model-faults formal-faults synth pnr gate (outside CI)"

ci:
	$(PYTHON) $(TT_ROOT)/scripts/ci.py $(if $(CI_JOBS),--jobs $(CI_JOBS))

lint: lint-verilator lint-slang

# Both blocks, each at its default size and at the ends of its build parameters.
CALO_LINT_SIZES = "" \
  "-DTT_CALO_N_ETA=8 -DTT_CALO_ALIGN_DEPTH=4 -DTT_CALO_RING_DEPTH=64 -DTT_CALO_HOT_WINDOW_LOG2=8" \
  "-DTT_CALO_ALIGN_DEPTH=32 -DTT_CALO_RING_DEPTH=1024"

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module tattler_tcu $(TT_ROOT)/rtl/lint.vlt -f $(FILELIST)
	for size in $(CALO_LINT_SIZES); do \
	  echo "tattler_calo $$size"; \
	  $(VERILATOR) --lint-only -Wall --top-module tattler_calo $$size $(TT_ROOT)/rtl/lint.vlt \
	    -f $(CALO_FILELIST) || exit 1; \
	done

lint-slang:
	$(SLANG) --top tattler_tcu -Weverything -Werror -f $(FILELIST)
	for size in $(CALO_LINT_SIZES); do \
	  echo "tattler_calo $$size"; \
	  $(SLANG) --top tattler_calo -Weverything -Werror $$size -f $(CALO_FILELIST) || exit 1; \
	done

elab:
	mkdir -p $(BUILD)/elab
	TT_ELAB_TOP=tattler_tcu $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c $(TT_ROOT)/syn/elab.tcl
	TT_ELAB_TOP=tattler_calo $(YOSYS) -q -l $(BUILD)/elab/yosys_calo.log -c $(TT_ROOT)/syn/elab.tcl

# The test builds carry the coverage points, and every run that passes leaves its data for
# make coverage in the same BUILD.
test:
	status=0; \
	$(PYTHON) $(TT_ROOT)/dv/unit/run_unit.py --build $(BUILD)/unit --coverage \
	  $(if $(TEST_JOBS),--jobs $(TEST_JOBS)) || status=1; \
	$(PYTHON) $(TT_ROOT)/dv/run_tests.py --build $(BUILD) --coverage \
	  $(if $(TEST_JOBS),--jobs $(TEST_JOBS)) || status=1; \
	$(PYTHON) $(TT_ROOT)/dv/calo/unit/run_unit.py --build $(BUILD)/calo_unit --coverage \
	  $(if $(TEST_JOBS),--jobs $(TEST_JOBS)) || status=1; \
	$(PYTHON) $(TT_ROOT)/dv/calo/run_tests.py --build $(BUILD)/calo --coverage \
	  $(if $(TEST_JOBS),--jobs $(TEST_JOBS)) || status=1; \
	exit $$status

test-top:
	$(PYTHON) $(TT_ROOT)/dv/run_tests.py --build $(BUILD)

test-calo:
	$(PYTHON) $(TT_ROOT)/dv/calo/run_tests.py --build $(BUILD)/calo

test-unit:
	$(PYTHON) $(TT_ROOT)/dv/unit/run_unit.py --build $(BUILD)/unit

mutants:
	$(PYTHON) $(TT_ROOT)/scripts/mutants.py run --build $(BUILD) --jobs $(MUTANT_JOBS) \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))

coverage:
	status=0; \
	$(PYTHON) $(TT_ROOT)/scripts/coverage.py --build $(BUILD) || status=1; \
	$(PYTHON) $(TT_ROOT)/scripts/coverage.py --build $(BUILD) --block calo || status=1; \
	exit $$status

formal:
	$(PYTHON) $(TT_ROOT)/formal/run.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS)

# Outside CI. A prove task runs two solvers, so the deliberate test bugs run one at a time.
.PHONY: formal-faults
formal-faults:
	$(PYTHON) $(TT_ROOT)/formal/run.py --build $(BUILD)/formal --faults --jobs 1

model-selftest:
	mkdir -p $(BUILD)/model
	$(CC) -O2 -Wall -Wextra -std=c11 -I$(TT_ROOT)/sw/include $(TT_ROOT)/dv/model/tt_model.c \
	  $(TT_ROOT)/dv/model/tt_model_selftest.c -o $(BUILD)/model/tt_model_selftest
	$(BUILD)/model/tt_model_selftest
	$(CC) -O2 -Wall -Wextra -std=c11 -I$(TT_ROOT)/sw/include $(TT_ROOT)/dv/calo/model/tt_calo_model.c \
	  $(TT_ROOT)/dv/calo/model/tt_calo_model_selftest.c -o $(BUILD)/model/tt_calo_model_selftest
	$(BUILD)/model/tt_calo_model_selftest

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

# LAYOUT (outside CI)
# Each unit is its own top at the reduced size, with the block's clock and port budgets.
PNR_UNITS ?= tt_regs tt_link_rx tt_class tt_prescale tt_cmd tt_token tt_history tt_lumi
PNR_DIR ?= $(BUILD)/pnr
PNR_CORES ?= 4

PNR_FLOW = TMPDIR=/tmp TERM=xterm $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(TT_ROOT)/syn/config.mk WORK_HOME=$(PNR_DIR)/$$unit DESIGN_NAME=$$unit \
  TT_SIZE=reduced NUM_CORES=$(PNR_CORES)

# The flow's final report gives one worst slack over both corners, so syn/pnr_sta.tcl times
# the final layout again per corner. The run step does not pass on an OpenROAD error, and
# report_pnr.py fails instead when the figures are missing or older than the layout.
.PHONY: pnr
pnr:
	status=0; \
	for unit in $(PNR_UNITS); do \
	  mkdir -p $(PNR_DIR)/$$unit; \
	  ( cd $(PNR_DIR)/$$unit && $(PNR_FLOW) finish && \
	    $(PNR_FLOW) RUN_SCRIPT=$(TT_ROOT)/syn/pnr_sta.tcl RUN_LOG_NAME_STEM=6_tt_sta run ) \
	    > $(PNR_DIR)/$$unit/flow.log 2>&1 || status=1; \
	  $(PYTHON) $(TT_ROOT)/syn/report_pnr.py $(PNR_DIR)/$$unit --design $$unit || status=1; \
	done; \
	exit $$status

# GATE-LEVEL CHECKS (outside CI)
# Every check uses the block netlist of make synth TT_SIZE=reduced in the same BUILD.
GATE_DIR ?= $(BUILD)/gate
GATE_NETLIST ?= $(SYNTH_DIR)/results/asap7/tattler_tcu/reduced/1_2_yosys.v
GATE_SEED ?= 1
ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
# The cell models set their own `timescale, which carries over to the files after them, so
# they come last.
GATE_MODELS = $(wildcard $(TT_ROOT)/dv/macros/*.sv) $(ASAP7_CELL_MODELS)
# Verilator takes the flop cells from dv/gate in place of the flow's sequential cell file,
# whose primitives let a flop see the value another flop takes at the same clock edge.
ASAP7_SEQ_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*SEQ_RVT*.v)
GATE_VERILATOR_MODELS = $(wildcard $(TT_ROOT)/dv/macros/*.sv) \
  $(filter-out $(ASAP7_SEQ_MODELS),$(ASAP7_CELL_MODELS)) $(TT_ROOT)/dv/gate/tt_gate_cells.v
GATE_DEFINES = -DTT_N_CHANNELS=4 -DTT_N_CLASSES=16 -DTT_N_TOKENS=256 -DTT_ALIGN_DEPTH=4 \
  -DTT_GATE_NETLIST
IVERILOG ?= iverilog
VVP ?= vvp

# Tests run on the simulator of gate-smoke, as test:seed with the seeds of make test. irq raises
# the sticky bits and irq_o, and live_reads seed 127 reads STATUS in the cycle after the locking
# strobe.
GATE_TESTS ?= irq:1 live_reads:127

.PHONY: gate gate-netlist gate-cells gate-smoke gate-tests gate-reset
gate:
	status=0; \
	$(MAKE) --no-print-directory gate-cells || status=1; \
	$(MAKE) --no-print-directory gate-smoke || status=1; \
	$(MAKE) --no-print-directory gate-tests || status=1; \
	$(MAKE) --no-print-directory gate-reset || status=1; \
	exit $$status

gate-netlist:
	@test -s $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST)," \
	  "run make synth TT_SIZE=reduced BUILD=$(BUILD) first"; exit 1; }
	@test -n "$(ASAP7_CELL_MODELS)" || { echo "gate: no cell models in $(FLOW_HOME)"; exit 1; }
	@test -n "$(ASAP7_SEQ_MODELS)" || { echo "gate: no sequential cell models in" \
	  "$(FLOW_HOME)"; exit 1; }

# The flop models of dv/gate must cover exactly the sequential cells of the netlist, and are run
# against the flow's models in Icarus. Their copy is renamed so that both can be loaded.
GATE_CELL_CYCLES ?= 100000
gate-cells: gate-netlist
	mkdir -p $(GATE_DIR)/cells
	sed -n 's/^module \([A-Za-z0-9_]*\) .*/\1/p' $(ASAP7_SEQ_MODELS) | sort -u \
	  > $(GATE_DIR)/cells/library.txt
	grep -oE '^ *[A-Za-z0-9_]+_ASAP7_75t_R ' $(GATE_NETLIST) | tr -d ' ' | sort -u \
	  | comm -12 - $(GATE_DIR)/cells/library.txt > $(GATE_DIR)/cells/netlist.txt
	sed -n 's/^module \([A-Za-z0-9_]*\) .*/\1/p' $(TT_ROOT)/dv/gate/tt_gate_cells.v | sort -u \
	  > $(GATE_DIR)/cells/models.txt
	@echo "FIGURE sequential cell types in the netlist:" $$(cat $(GATE_DIR)/cells/netlist.txt)
	@cmp -s $(GATE_DIR)/cells/netlist.txt $(GATE_DIR)/cells/models.txt || { echo "FAIL gate cells:" \
	  "dv/gate/tt_gate_cells.v models" $$(cat $(GATE_DIR)/cells/models.txt); exit 1; }
	sed 's/^module \([A-Za-z0-9_]*_ASAP7_75t_R\) /module \1_model /' \
	  $(TT_ROOT)/dv/gate/tt_gate_cells.v > $(GATE_DIR)/cells/tt_gate_cells_model.v
	$(IVERILOG) -g2012 -o $(GATE_DIR)/cells/tt_gate_cells.vvp -s tt_gate_cells_tb \
	  $(TT_ROOT)/dv/gate/tt_gate_cells_tb.sv $(GATE_DIR)/cells/tt_gate_cells_model.v \
	  $(ASAP7_SEQ_MODELS) \
	  > $(GATE_DIR)/cells/build.log 2>&1 || { tail -20 $(GATE_DIR)/cells/build.log; exit 1; }
	cd $(GATE_DIR)/cells && $(VVP) -n tt_gate_cells.vvp +CYCLES=$(GATE_CELL_CYCLES) \
	  +SEED=$(GATE_SEED) > cells.log 2>&1; \
	  code=$$?; grep -E '^(FIGURE|PASS|FAIL|MISMATCH)' cells.log; \
	  test $$code -eq 0 && grep -q '^PASS gate cells' cells.log

# The testbench binds the formal property files into tt_token and tt_cmd_resp, which the
# netlist no longer holds, so the netlist build leaves them out.
# Verilator's -j would also merge the generated C++ into one file per job, about 100 MB each
# for this netlist, so the jobs are passed to make alone. Every file is compiled at -O0,
# because the build time of the 290 MB of C++ outweighs the run time of the smoke test.
gate-smoke: gate-netlist
	mkdir -p $(GATE_DIR)/smoke
	rm -f $(GATE_DIR)/smoke/Vtt_tb
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique \
	  --timescale 1ps/1ps --top-module tt_tb -Mdir $(GATE_DIR)/smoke/obj \
	  -o $(GATE_DIR)/smoke/Vtt_tb -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
	  -MAKEFLAGS "-j 2 OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" $(GATE_DEFINES) \
	  +incdir+$(TT_ROOT)/rtl +incdir+$(TT_ROOT)/dv/tb $(TT_ROOT)/rtl/tt_pkg.sv \
	  $(TT_ROOT)/dv/tb/tt_tb.vlt $(TT_ROOT)/dv/tb/tt_tb_pkg.sv $(TT_ROOT)/dv/tb/tt_tb.sv \
	  $(GATE_NETLIST) $(GATE_VERILATOR_MODELS) $(TT_ROOT)/dv/tb/tt_tb_errors.cpp \
	  $(TT_ROOT)/dv/model/tt_model.c -CFLAGS -I$(TT_ROOT)/dv/model \
	  > $(GATE_DIR)/smoke/build.log 2>&1 || { tail -20 $(GATE_DIR)/smoke/build.log; exit 1; }
	cd $(GATE_DIR)/smoke && ./Vtt_tb +TEST=smoke +SEED=$(GATE_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(GATE_SEED) > smoke.log 2>&1; \
	  code=$$?; grep -E '^(FIGURE|PASS|FAIL)' smoke.log; \
	  test $$code -eq 0 && grep -q '^PASS smoke' smoke.log

# A simulator older than the netlist belongs to another synthesis run, so it is not used.
gate-tests: gate-netlist
	@test -n "$(strip $(GATE_TESTS))" || { echo "gate: GATE_TESTS is empty"; exit 1; }
	@test $(GATE_DIR)/smoke/Vtt_tb -nt $(GATE_NETLIST) || { echo "gate: no simulator of this" \
	  "netlist in $(GATE_DIR)/smoke, run make gate-smoke first"; exit 1; }
	mkdir -p $(GATE_DIR)/tests
	status=0; \
	for entry in $(GATE_TESTS); do \
	  name=$${entry%%:*}; seed=$${entry#*:}; log=$${name}_$${seed}.log; start=$$(date +%s); \
	  ( cd $(GATE_DIR)/tests && $(GATE_DIR)/smoke/Vtt_tb +TEST=$$name +SEED=$$seed \
	    +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED) > $$log 2>&1 ); \
	  code=$$?; grep -E '^(FIGURE|PASS|FAIL)' $(GATE_DIR)/tests/$$log; \
	  echo "gate-tests: $$name seed $$seed ran $$(( $$(date +%s) - start )) s, exit code $$code"; \
	  if test $$code -ne 0 || ! grep -q "^PASS $$name seed=$$seed" $(GATE_DIR)/tests/$$log; then \
	    echo "FAIL gate-tests $$name seed $$seed, see $(GATE_DIR)/tests/$$log"; status=1; \
	  fi; \
	done; \
	exit $$status

gate-reset: gate-netlist
	mkdir -p $(GATE_DIR)/reset
	$(IVERILOG) -g2012 -o $(GATE_DIR)/reset/tt_gate_reset.vvp -s tt_gate_reset_tb \
	  $(TT_ROOT)/dv/gate/tt_gate_reset_tb.sv $(GATE_NETLIST) $(GATE_MODELS) \
	  > $(GATE_DIR)/reset/build.log 2>&1 || { tail -20 $(GATE_DIR)/reset/build.log; exit 1; }
	cd $(GATE_DIR)/reset && $(VVP) -n tt_gate_reset.vvp > reset.log 2>&1; \
	  code=$$?; grep -E '^(FIGURE|PASS|FAIL|unknown)' reset.log; \
	  test $$code -eq 0 && grep -q '^PASS gate reset' reset.log

# PROTOCOL MODEL (outside CI)
RUMUR ?= rumur
MODEL_TIMEOUT ?= 300

.PHONY: model
model:
	mkdir -p $(BUILD)/model-check
	$(PYTHON) $(TT_ROOT)/scripts/model_check.py --build $(BUILD)/model-check --timeout $(MODEL_TIMEOUT)

.PHONY: model-faults
model-faults:
	mkdir -p $(BUILD)/model-check
	$(PYTHON) $(TT_ROOT)/scripts/model_check.py --build $(BUILD)/model-check --timeout $(MODEL_TIMEOUT) --faults

-include $(TT_ROOT)/dv/Makefile.inc
