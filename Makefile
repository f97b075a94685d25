# ============================================================================
# Makefile  Lint, test, elaboration and synthesis of Nekkar-MIMO
# ============================================================================

SHELL          := /bin/bash
.SHELLFLAGS    := -o pipefail -c
BUILD_DIR      ?= build
TOP            := nkr_top
FILELIST       := rtl/nkr.f
WAIVERS        := dv/lint/verilator.vlt
KNOWN_FAILURES := dv/tests/known_failures.txt

VERILATOR      ?= verilator
SLANG          ?= slang
YOSYS          ?= yosys
RUMUR          ?= rumur
VERIBLE_FORMAT ?= verible-verilog-format

# Yosys and the flow hang in abc under a long TMPDIR.
export TMPDIR  := /tmp

.PHONY: all accept lint test elab synth synth-probe flow_home model numerics format-check clean FORCE
all: lint test elab

# ----------------------------------------------------------------------------
# Shipped builds as antennas_layers_prbs
# ----------------------------------------------------------------------------
BUILDS := 64_16_273 16_4_273 32_8_273

build_params = -GNKR_ANTENNAS=$(word 1,$(subst _, ,$(1))) \
               -GNKR_LAYERS=$(word 2,$(subst _, ,$(1))) \
               -GNKR_PRBS=$(word 3,$(subst _, ,$(1)))

$(FILELIST):
	@echo "Design file list $(FILELIST) is missing" >&2
	@exit 1

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
SLANG_FLAGS := --std 1364-2005 -Weverything -Werror

# Signed datapath registers take unsigned ports and wires by design, and
# Verilog-2005 has no cast that would make each of these explicit.
SLANG_FLAGS += -Wno-sign-conversion

# Nets named unused_ collect deliberately unused bits for Verilator, which
# flags any other unused bit (UNUSEDSIGNAL).
SLANG_FLAGS += -Wno-unused-but-set-net

# Verilator's UNUSEDSIGNAL reports every unused net, and the unused_ nets
# that collect deliberately unused bits are used by nothing.
SLANG_FLAGS += -Wno-unused-net

# Index arithmetic multiplies an unsigned select by an integer localparam,
# which Verilog-2005 cannot type explicitly.
SLANG_FLAGS += -Wno-arith-op-mismatch

# The generated seed tables list every index value, so a default branch
# would be unreachable.
SLANG_FLAGS += -Wno-case-default

# The common library holds the CRC-32 for the tree port, which is not built.
SLANG_FLAGS += -Wno-unused-def

# The shared localparam headers are included whole into every module, so
# most of their names go unused in any one module.
SLANG_FLAGS += --suppress-warnings rtl/include/

lint: $(BUILDS:%=lint-verilator-%) $(BUILDS:%=lint-slang-%)

lint-verilator-%: $(FILELIST) FORCE
	@echo "Verilator lint, build $*"
	@$(VERILATOR) --lint-only --quiet -Wall $(WAIVERS) -f $(FILELIST) --top-module $(TOP) \
	  $(call build_params,$*)

lint-slang-%: $(FILELIST) FORCE
	@echo "slang lint, build $*"
	@$(SLANG) -q $(SLANG_FLAGS) -f $(FILELIST) --top $(TOP) \
	  $(subst -G,-G ,$(call build_params,$*))

format-check:
	@$(VERIBLE_FORMAT) --verify --inplace $$(find rtl -name '*.v' -o -name '*.vh' | sort)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# Test T lives in dv/unit/T or dv/top/T: tb_T.sv holds module tb_T, files.f
# lists the sources (paths from the repository root, DPI C or C++ included,
# tb_T.sv added last unless listed), seeds.txt the fixed seeds and
# vflags.txt extra Verilator flags.
UNIT_TESTS := common ing che wst gram inv mac wgen post seq
TOP_TESTS  := smoke uc1_short corners resets backpressure regs sweep_a16_l4 sweep_a32_l8 \
              sweep_a64_l8

# Long acceptance runs, outside CI
ACCEPT_TESTS := uc1_full

TEST_TIMEOUT ?= 900
ALL_TESTS    := $(UNIT_TESTS) $(TOP_TESTS)
TEST_RESULTS := $(ALL_TESTS:%=$(BUILD_DIR)/test/%/result) $(BUILD_DIR)/test/numpy/result

test_dir = $(if $(filter $(1),$(TOP_TESTS) $(ACCEPT_TESTS)),dv/top/$(1),dv/unit/$(1))

# C and C++ sources are compiled inside the build folder, so they include
# project headers by their path from the repository root.
export NKR_VERILATOR = $(VERILATOR) --binary --timing --assert -Wall $(WAIVERS) -j 2 \
  --x-assign unique --x-initial unique --timescale 1ns/1ps -CFLAGS -I$(CURDIR)
export NKR_TEST_TIMEOUT = $(TEST_TIMEOUT)

test: $(TEST_RESULTS)
	@if [ -z "$(strip $(ALL_TESTS))" ]; then echo "No test in UNIT_TESTS or TOP_TESTS" >&2; exit 1; fi
	@cat $(TEST_RESULTS) | awk ' \
	  { count[$$1]++ } \
	  $$1 == "FAIL" || $$1 == "XFAIL" || $$1 == "XPASS" { print } \
	  END { \
	    printf "%d xfail, %d xpass\n", count["XFAIL"], count["XPASS"]; \
	    printf "%d passed, %d failed\n", count["PASS"] + count["XPASS"], count["FAIL"]; \
	    exit count["FAIL"] > 0 \
	  }'

test-%: $(BUILD_DIR)/test/%/result
	@true

# The model's double-precision path against NumPy's linear solver
$(BUILD_DIR)/test/numpy/result: FORCE
	@mkdir -p $(@D)
	@if python3 dv/model/check_numpy.py > $(@D)/numpy.log 2>&1; then \
	  echo "PASS numpy:1" | tee $@; else echo "FAIL numpy:1 (see $(@D)/numpy.log)" | tee $@; fi

accept: $(ACCEPT_TESTS:%=$(BUILD_DIR)/test/%/result)
	@cat $^

$(BUILD_DIR)/test/%/result: FORCE
	@dv/bin/run_test $* $(call test_dir,$*) $(@D) $(KNOWN_FAILURES)

# ----------------------------------------------------------------------------
# Inverter numerics study and model cross-check (outside CI, about 12 min)
# ----------------------------------------------------------------------------
NUMERICS_DIR := $(BUILD_DIR)/numerics
CC           ?= cc

numerics:
	@mkdir -p $(NUMERICS_DIR)
	$(CC) -O2 -std=gnu11 -I. -o $(NUMERICS_DIR)/nkr_numerics \
	  dv/numerics/nkr_numerics.c dv/numerics/nkr_inv_ref.c -lm
	$(NUMERICS_DIR)/nkr_numerics --trials 40 | tee $(NUMERICS_DIR)/numerics.txt
	$(CC) -O2 -std=gnu11 -I. -o $(NUMERICS_DIR)/nkr_inv_xchk \
	  dv/numerics/nkr_inv_xchk.c dv/numerics/nkr_inv_ref.c dv/model/nkr_model_inv.c -lm
	$(NUMERICS_DIR)/nkr_inv_xchk --trials 20000

# ----------------------------------------------------------------------------
# Elaboration checks
# ----------------------------------------------------------------------------
elab: $(FILELIST)
	@mkdir -p $(BUILD_DIR)/elab
	@$(YOSYS) -q -l $(BUILD_DIR)/elab/elab.log -s syn/elab.ys
	@awk '$$2 == "cells" && !cells { cells = $$1 } $$2 == "wires" && !wires { wires = $$1 } \
	  END { printf "elab: %s cells, %s wires; no latch, loop, undriven or multiply driven net\n", \
	  cells, wires }' $(BUILD_DIR)/elab/elab.log

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile NUM_CORES=2

flow_home:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not point to OpenROAD-flow-scripts" >&2; exit 1; }

synth: $(FILELIST) flow_home
	$(FLOW) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(BUILD_DIR))/syn synth
	$(FLOW) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(BUILD_DIR))/syn \
	  run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=1_timing

# Arithmetic timing probes: each probe through synthesis and floorplan in
# each flow variant, then one table row a pipeline stage.
PROBE_NAMES    := $(shell sed -n 's/^PROBE_NAMES *= *//p' syn/probe/config.mk)
PROBE_VARIANTS ?= noabc abc booth
PROBE_DIR      := $(BUILD_DIR)/probe
PROBE_ROWS     := $(foreach v,$(PROBE_VARIANTS),$(PROBE_NAMES:%=$(PROBE_DIR)/rows/%.$(v)))

probe_flow = $(FLOW) DESIGN_CONFIG=$(CURDIR)/syn/probe/config.mk WORK_HOME=$(abspath $(PROBE_DIR)) \
  PROBE=$(basename $(1)) FLOW_VARIANT=$(patsubst .%,%,$(suffix $(1)))

synth-probe: $(PROBE_ROWS)
	@printf "%-16s %-12s %8s %8s %7s %5s\n" stage variant delay_ps slack_ps cells regs
	@cat $(PROBE_ROWS)

$(PROBE_DIR)/rows/%: flow_home FORCE
	@mkdir -p $(@D)
	@rm -rf $(foreach d,logs objects reports results, \
	  $(PROBE_DIR)/$(d)/asap7/probe_$(basename $*)/$(patsubst .%,%,$(suffix $*)))
	@echo "probe $*"
	@SECONDS=0; $(call probe_flow,$*) floorplan > $(PROBE_DIR)/$*.log 2>&1 \
	  || { echo "probe $* failed, see $(PROBE_DIR)/$*.log" >&2; exit 1; }; \
	  echo "probe $* flow took $$SECONDS s"
	@$(call probe_flow,$*) run RUN_SCRIPT=$(CURDIR)/syn/probe/report.tcl \
	  RUN_LOG_NAME_STEM=probe_report > $(PROBE_DIR)/$*.report.log 2>&1 \
	  || { echo "probe $* report failed, see $(PROBE_DIR)/$*.report.log" >&2; exit 1; }
	@cp $(PROBE_DIR)/reports/asap7/probe_$(basename $*)/$(patsubst .%,%,$(suffix $*))/probe_stages.txt $@

# ----------------------------------------------------------------------------
# Protocol models
# ----------------------------------------------------------------------------
model:
	@command -v $(RUMUR) >/dev/null || { echo "rumur is missing (apt-get install rumur)" >&2; exit 1; }
	@dv/bin/run_models $(BUILD_DIR)/model

# ----------------------------------------------------------------------------
# Housekeeping
# ----------------------------------------------------------------------------
clean:
	rm -rf $(BUILD_DIR)

FORCE:
