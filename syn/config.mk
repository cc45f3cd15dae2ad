export PLATFORM = asap7
export DESIGN_NAME ?= tattler_tcu
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export TT_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
TT_MACRO_MODELS := $(wildcard $(TT_ROOT)/dv/macros/*.sv)
TT_UNITS = tt_regs tt_link_rx tt_class tt_prescale tt_cmd tt_token tt_history tt_lumi
TT_CALO_UNITS = tt_calo_regs tt_calo_link_rx tt_calo_lut tt_calo_cluster tt_calo_jet tt_calo_out \
  tt_calo_ring

# BLOCK
# Tattler-CALO and its units take their own file list and build macros.
ifneq ($(filter tattler_calo tt_calo_%,$(DESIGN_NAME)),)
TT_BLOCK = tattler_calo
else
TT_BLOCK = tattler_tcu
endif
TT_RTL_FILES := $(shell sed -e 's|$${TT_ROOT}|$(TT_ROOT)|' -e '/^+incdir/d' \
  $(TT_ROOT)/rtl/$(TT_BLOCK).f)

# BUILD SIZE
# TT_SIZE=reduced builds the smallest sizes of the interface specification, in its own
# FLOW_VARIANT folder so it never overwrites the default build.
TT_SIZE ?= default
# Tattler-CALO keeps its default hot-tower window of 2^16 crossings at the reduced size. The window
# sets the width of the hot monitor counters in tt_calo_lut, so the cell counts are those of the
# widest counters.
ifeq ($(TT_SIZE),reduced)
ifeq ($(TT_BLOCK),tattler_calo)
TT_SIZE_DEFINES = -D TT_CALO_N_ETA=8 -D TT_CALO_ALIGN_DEPTH=4 -D TT_CALO_RING_DEPTH=64 \
  -D TT_CALO_HOT_WINDOW_LOG2=16
else
TT_SIZE_DEFINES = -D TT_N_CHANNELS=4 -D TT_N_CLASSES=16 -D TT_N_TOKENS=256 -D TT_ALIGN_DEPTH=4
endif
export FLOW_VARIANT = reduced
else ifneq ($(TT_SIZE),default)
$(error TT_SIZE must be default or reduced)
endif

export VERILOG_FILES = $(TT_RTL_FILES) $(TT_MACRO_MODELS)
export VERILOG_INCLUDE_DIRS = $(TT_ROOT)/rtl
export VERILOG_DEFINES = -D TT_RAM_MACROS $(TT_SIZE_DEFINES)
export SDC_FILE = $(TT_ROOT)/syn/constraints.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=
# Slang names each module after its instance path, so the units are kept by those names.
ifeq ($(DESIGN_NAME),tattler_tcu)
export SYNTH_KEEP_MODULES = $(foreach unit,$(TT_UNITS),$(unit)$$tattler_tcu.u_$(patsubst tt_%,%,$(unit)))
endif
ifeq ($(DESIGN_NAME),tattler_calo)
export SYNTH_KEEP_MODULES = $(foreach unit,$(TT_CALO_UNITS),\
  $(unit)$$tattler_calo.u_$(patsubst tt_calo_%,%,$(unit)))
endif

# RAM MACROS
TT_MACROS = fakeram7_64x256 fakeram_256x64 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(TT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(TT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
# A fakeram7_64x256 has all its pins on one vertical edge. In tt_class the 2 um halo let the
# placer set two macros pin edge to pin edge with a 4 um channel between them, where global route
# overflowed, so that unit keeps 8 um free on the left and right of every macro.
ifeq ($(DESIGN_NAME),tt_class)
export MACRO_PLACE_HALO = 8 2
endif

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export TNS_END_PERCENT = 100

# CLOCK TREE AND HOLD REPAIR
# The repair after clock-tree synthesis runs in syn/cts_repair.tcl, once the port budgets count
# from the unit's own clock tree. Padding every hold endpoint up to the margin takes more buffers
# in tt_prescale than the flow's limit of 20 % of the instances.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(TT_ROOT)/syn/cts_repair.tcl
export TT_MAX_BUFFER_PERCENT = 100
# Detailed route with extracted parasitics takes part of the hold slack left by the repair after
# global route (the hold drop of syn/report_pnr.py), so both repairs leave this much at BC.
export HOLD_SLACK_MARGIN = 40
