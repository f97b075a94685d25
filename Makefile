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

.PHONY: all accept ci lint test elab coverage formal formal-ci mutants mutants-draw synth synth-probe pnr \
        flow_home model numerics format-check clean FORCE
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

# ANSI port lists take their widths from the localparam headers, which are
# included in the module body after the port list.
SLANG_FLAGS += --allow-use-before-declare

lint: format-check $(BUILDS:%=lint-verilator-%) $(BUILDS:%=lint-slang-%)

lint-verilator-%: $(FILELIST) FORCE
	@echo "Verilator lint, build $*"
	@$(VERILATOR) --lint-only --quiet -Wall $(WAIVERS) -f $(FILELIST) --top-module $(TOP) \
	  $(call build_params,$*)

lint-slang-%: $(FILELIST) FORCE
	@echo "slang lint, build $*"
	@$(SLANG) -q $(SLANG_FLAGS) -f $(FILELIST) --top $(TOP) \
	  $(subst -G,-G ,$(call build_params,$*))

format-check:
	@echo "Verible format check of rtl/"
	@$(VERIBLE_FORMAT) --verify --inplace $$(find rtl -name '*.v' -o -name '*.vh' | sort)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# Each top-level test is dv/top/tests/<test>.svh, built into tb_top once per
# configuration and selected with +test. Each folder of dv/unit is a unit
# test with its own testbench. A run is named test/build/seed.
RUNS        := $(shell dv/bin/list_runs)
CI_RUNS     := $(patsubst ci/%,%,$(filter ci/%,$(RUNS)))

# make -j starts the runs, and the builds they need, in the order of this
# list. The longest runs go first, then the other runs of the slowest builds,
# so that short runs fill the end. The lists hold measured figures and only
# set the order.
SLOW_TESTS  := accuracy che reconfig frame_wrap tree_drop tree_identity tree_quad edge_bundles \
               bad_input corners
SLOW_BUILDS := a128_l16_c1 a16_l8_c4 a16_l4_c4 a64_l16_c2 a32_l8_c2 a16_l4_c2 a64_l16_c1
runs_on      = $(foreach run,$(2),$(if $(filter $(1),$(word 2,$(subst /, ,$(run)))),$(run)))
SLOW_RUNS   := $(foreach test,$(SLOW_TESTS),$(filter $(test)/%,$(CI_RUNS)))
SLOW_RUNS   += $(foreach build,$(SLOW_BUILDS),$(filter-out $(SLOW_RUNS),$(call runs_on,$(build),$(CI_RUNS))))
CI_RUNS     := $(SLOW_RUNS) $(filter-out $(SLOW_RUNS),$(CI_RUNS))
ACCEPT_RUNS := $(patsubst accept/%,%,$(filter accept/%,$(RUNS)))
UNIT_TESTS  := $(patsubst dv/unit/%/,%,$(wildcard dv/unit/*/))

TEST_TIMEOUT ?= 900
NUMPY_RESULT := $(BUILD_DIR)/test/numpy/result

run_results = $(1:%=$(BUILD_DIR)/test/%/result)
run_test    = $(word 1,$(subst /, ,$(1)))
runs_of     = $(foreach run,$(2),$(if $(filter $(1),$(call run_test,$(run))),$(run)))
run_build   = $(strip $(if $(filter $(call run_test,$(1)),$(UNIT_TESTS)), \
  $(BUILD_DIR)/unit/$(call run_test,$(1))/$(word 2,$(subst /, ,$(1))), \
  $(BUILD_DIR)/top/$(word 2,$(subst /, ,$(1)))))

# The C++ of each build is compiled by a make of its own under this make's
# job server. C and C++ sources include project headers by their path from
# the repository root.
export NKR_VERILATOR = $(VERILATOR) --cc --exe --main --timing --assert -Wall $(WAIVERS) \
  --x-assign unique --x-initial unique --timescale 1ns/1ps --output-split-cfuncs 1000 \
  -CFLAGS -I$(CURDIR)
export NKR_TEST_TIMEOUT = $(TEST_TIMEOUT)

# ccache, where installed, lets a mutant build or a rebuild after a small
# change compile only the C++ files that changed.
export OBJCACHE   := $(notdir $(shell command -v ccache))
export CCACHE_DIR := $(abspath $(BUILD_DIR))/ccache
export CCACHE_MAXSIZE := 2G

summarize = awk '{ count[$$1]++ } \
  $$1 == "FAIL" || $$1 == "XFAIL" || $$1 == "XPASS" { print } \
  END { \
    printf "%d xfail, %d xpass\n", count["XFAIL"], count["XPASS"]; \
    printf "%d passed, %d failed\n", count["PASS"] + count["XPASS"], count["FAIL"]; \
    exit count["FAIL"] > 0 || NR == 0 \
  }' $(1) /dev/null

test: $(call run_results,$(CI_RUNS)) $(NUMPY_RESULT)
	@$(call summarize,$^)

accept: $(call run_results,$(ACCEPT_RUNS))
	@$(call summarize,$^)

.SECONDEXPANSION:
test-%: $$(call run_results,$$(call runs_of,$$*,$$(CI_RUNS) $$(ACCEPT_RUNS))) \
        $$(if $$(filter numpy,$$*),$$(NUMPY_RESULT))
	@$(if $^,,echo "No test or unit named $*" >&2; exit 1)
	@$(call summarize,$^)

$(BUILD_DIR)/test/%/result: $$(call run_build,$$*)/build.log FORCE
	@dv/bin/run_test $* $(call run_build,$*) $(@D) $(KNOWN_FAILURES)

$(BUILD_DIR)/top/%/build.log: FORCE
	@dv/bin/build_tb top $* $(@D)

$(BUILD_DIR)/unit/%/build.log: FORCE
	@dv/bin/build_tb $(subst /, ,$*) $(@D)

# The model's double-precision path against NumPy's linear solver
$(NUMPY_RESULT): FORCE
	@mkdir -p $(@D)
	@if python3 dv/model/check_numpy.py > $(@D)/numpy.log 2>&1; then \
	  echo "PASS numpy:1" | tee $@; else \
	  echo "FAIL numpy:1 ($$(tail -n 1 $(@D)/numpy.log 2>/dev/null || echo no log written), see $(@D)/numpy.log)" \
	  | tee $@; fi

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
# Each row of the table is applied to its own copy of rtl/ and run against
# the last build of its unit test, whose unmutated runs must pass for the row
# to count.
MUTANT_TABLE   := dv/mutants/mutants.tsv
MUTANTS        := $(shell awk -F'\t' '/^M[0-9]/ { print $$1 }' $(MUTANT_TABLE) 2>/dev/null)
MUTANT_UNITS   := $(sort $(shell awk -F'\t' '/^M[0-9]/ { print $$8 }' $(MUTANT_TABLE) 2>/dev/null))
# A mutant that stalls a unit test can run it to its cycle watchdog, which
# takes the dl test about 100 s of CPU time.
MUTANT_TIMEOUT ?= 600
export MUTANT_TIMEOUT

last_build     = $(word 2,$(subst /, ,$(lastword $(call runs_of,$(1),$(CI_RUNS)))))
MUTANT_BASE    := $(foreach unit,$(MUTANT_UNITS),$(filter $(unit)/$(call last_build,$(unit))/%,$(CI_RUNS)))

# The unmutated runs come first, so that make -j starts them ahead of the
# mutants.
mutants: $(call run_results,$(MUTANT_BASE)) $(MUTANTS:%=$(BUILD_DIR)/mutants/%/result)
	@dv/mutants/report $(BUILD_DIR)/mutants $(call run_results,$(MUTANT_BASE))

# Each mutant waits for the unmutated build of its unit, so that ccache can
# serve the C++ files that the mutation leaves unchanged.
MUTANT_PAIRS   := $(shell awk -F'\t' '/^M[0-9]/ { print $$1 ":" $$8 }' $(MUTANT_TABLE) 2>/dev/null)
mutant_unit     = $(patsubst $(1):%,%,$(filter $(1):%,$(MUTANT_PAIRS)))
mutant_base     = $(call run_build,$(firstword $(call runs_of,$(call mutant_unit,$(1)),$(MUTANT_BASE))))

$(BUILD_DIR)/mutants/%/result: $$(call mutant_base,$$*)/build.log FORCE
	@dv/mutants/run $* $(@D)

mutants-draw:
	@dv/mutants/draw $(BUILD_DIR)/mutants

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
# The CI runs of the builds below, run again on a coverage build of each.
# Every unit is placed in both, and only the two-chip build has its tree
# port in use. Instances of a module count as one, so a point is covered when
# any instance reaches it. The floors follow the requirements: 90% of lines
# and of branches, and every cover point of the bound checkers.
COVERAGE_BUILDS := a16_l4_c1 a16_l4_c2
COVERAGE_DIR    := $(BUILD_DIR)/coverage
COVERAGE_RUNS   := $(foreach build,$(COVERAGE_BUILDS),$(call runs_on,$(build),$(CI_RUNS)))
COVERAGE_UNITS  := ing che seq wst gram inv wgen mac post dl link common top
COVERAGE_FLOORS := line=90 branch=90 cover=100

# A coverage run takes about twice the CPU time of its test run.
COVERAGE_TIMEOUT ?= 2400

# These generated constant tables hold one case item an entry, so an unread
# entry is data and not logic.
COVERAGE_EXCLUDE := rtl/che/nkr_che_divmod_rom.v rtl/che/nkr_che_recip_rom.v \
                    rtl/common/nkr_rsqrt_rom.v
VERILATOR_COV   ?= verilator_coverage

# The data file of each run, about 1 MB, is kept compressed because the CI
# disk is small.
COVERAGE_DATA := $(COVERAGE_RUNS:%=$(COVERAGE_DIR)/%/coverage.dat.gz)

coverage: $(COVERAGE_RUNS:%=$(COVERAGE_DIR)/%/result)
	@status=0; $(call summarize,$^) || status=1; \
	  for file in $(COVERAGE_DATA); do \
	    [[ -f $$file ]] || { echo "FAIL coverage: $$file is missing"; status=1; }; done; \
	  $(VERILATOR_COV) --write $(COVERAGE_DIR)/coverage.dat \
	    $(foreach file,$(COVERAGE_DATA),<(gunzip -c $(file))) || status=1; \
	  dv/bin/coverage_summary $(COVERAGE_DIR)/coverage.dat --units $(COVERAGE_UNITS) \
	    $(COVERAGE_FLOORS:%=--floor %) $(COVERAGE_EXCLUDE:%=--exclude %) --known $(KNOWN_FAILURES) \
	    > $(COVERAGE_DIR)/coverage.txt || status=1; \
	  cat $(COVERAGE_DIR)/coverage.txt; rm -f $(COVERAGE_DIR)/coverage.dat $(COVERAGE_DATA); \
	  exit $$status

$(COVERAGE_DIR)/%/result: $$(COVERAGE_DIR)/top/$$(word 2,$$(subst /, ,$$*))/build.log FORCE
	@rm -f $(@D)/coverage.dat.gz
	@NKR_TEST_TIMEOUT=$(COVERAGE_TIMEOUT) NKR_RUN_ARGS=+verilator+coverage+file+$(@D)/coverage.dat \
	  dv/bin/run_test $* $(COVERAGE_DIR)/top/$(word 2,$(subst /, ,$*)) $(@D) $(KNOWN_FAILURES)
	@if [[ -f $(@D)/coverage.dat ]]; then gzip -f $(@D)/coverage.dat; fi

# Only the kinds with a floor are collected. --coverage adds toggle,
# expression and FSM points, which made each run five times slower and
# doubled the C++ compile time of the build.
$(COVERAGE_DIR)/top/%/build.log: FORCE
	@NKR_VERILATOR="$(NKR_VERILATOR) --coverage-line --coverage-user" dv/bin/build_tb top $* $(@D)

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------
# formal runs every proof at its full depth, outside CI. formal-ci runs the
# bounded forms of formal/ci in CI.
SBY          ?= sby
FORMAL_JOBS  := $(patsubst formal/%.sby,%,$(filter-out formal/ci/%,$(wildcard formal/*/*.sby)))
FORMAL_CI    := $(patsubst formal/%.sby,%,$(wildcard formal/ci/*.sby))

formal: $(FORMAL_JOBS:%=$(BUILD_DIR)/formal/%.result)
	@$(call summarize,$^)

formal-ci: $(FORMAL_CI:%=$(BUILD_DIR)/formal/%.result)
	@$(call summarize,$^)

# sby exits with 0 only when every task ends in PASS, so an UNKNOWN, ERROR or
# TIMEOUT result fails the job.
$(BUILD_DIR)/formal/%.result: formal/%.sby FORCE
	@mkdir -p $(@D)
	@if ! command -v $(SBY) >/dev/null; then echo "FAIL formal/$* ($(SBY) is not on PATH)" | tee $@; \
	elif (cd $(<D) && $(SBY) -f --prefix $(abspath $(basename $@)) $(<F)) > $(basename $@).log 2>&1; \
	  then echo "PASS formal/$* ($$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\))/\1 s/p' \
	    $(basename $@)/logfile.txt | tail -1))" | tee $@; \
	  else echo "FAIL formal/$* ($$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(basename $@).log | tail -1 | \
	    grep . || echo no result), see $(basename $@).log)" | tee $@; fi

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

# The whole design does not fit one run, so each unit is synthesized at full
# size on its own and timed with the port budgets of nkr.sdc. A unit may be
# run at fewer layers with SYNTH_LAYERS_<unit>, which keeps every datapath
# width.
SYNTH_UNITS ?= ing seq post wgen wst che inv gram mac link dl

# At 16 layers mac holds 256 and gram 136 complex MACs, about 2.4 and 1.3
# million cells. che, at 1.1 million cells, takes 72 minutes, so these two
# are run at fewer layers.
SYNTH_LAYERS_mac  ?= 4
SYNTH_LAYERS_gram ?= 8

SYNTH_DIR   := $(BUILD_DIR)/syn
SYNTH_ROWS  := $(SYNTH_UNITS:%=$(SYNTH_DIR)/rows/%)

synth_layers = $(or $(SYNTH_LAYERS_$(1)),16)
synth_flow   = $(FLOW) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(SYNTH_DIR)) \
  DESIGN_NAME=nkr_$(1) NKR_LAYERS=$(call synth_layers,$(1)) FLOW_VARIANT=l$(call synth_layers,$(1))
synth_report = $(SYNTH_DIR)/reports/asap7/nkr_$(1)/l$(call synth_layers,$(1))

synth: $(SYNTH_ROWS)
	@printf "%-6s %6s %9s %8s %6s %12s %8s %8s %8s %8s %8s %8s %7s %7s %9s %8s\n" unit layers \
	  cells regs macros area_um2 raw_ps wns_ps reg_ps in_ps out_ps hold_ps failing buffers \
	  wall_s peak_mb
	@cat $(SYNTH_ROWS)

synth-%: $(SYNTH_DIR)/rows/%
	@cat $<

$(SYNTH_DIR)/rows/%: $(FILELIST) flow_home FORCE
	@mkdir -p $(@D)
	@rm -rf $(foreach d,logs objects reports results,$(SYNTH_DIR)/$(d)/asap7/nkr_$*/l$(call synth_layers,$*))
	@echo "synth $* at $(call synth_layers,$*) layers"
	@/usr/bin/time -v -o $(SYNTH_DIR)/$*.time $(call synth_flow,$*) synth > $(SYNTH_DIR)/$*.log 2>&1 \
	  || { echo "synth $* failed, see $(SYNTH_DIR)/$*.log" >&2; exit 1; }
	@/usr/bin/time -v -o $(SYNTH_DIR)/$*.timing.time $(call synth_flow,$*) \
	  run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=1_timing \
	  > $(SYNTH_DIR)/$*.timing.log 2>&1 \
	  || { echo "timing $* failed, see $(SYNTH_DIR)/$*.timing.log" >&2; exit 1; }
	@awk -F': ' '/Elapsed \(wall clock\)/ { n = split($$2, t, ":"); s = 0; \
	  for (i = 1; i <= n; i++) s = s * 60 + t[i]; wall += s } \
	  /Maximum resident/ && $$2 / 1024 > peak { peak = $$2 / 1024 } \
	  END { printf "%9.0f %8.0f\n", wall, peak }' $(SYNTH_DIR)/$*.time $(SYNTH_DIR)/$*.timing.time \
	  > $(SYNTH_DIR)/$*.cost
	@paste -d ' ' $(call synth_report,$*)/synth_row.txt $(SYNTH_DIR)/$*.cost > $@

# Layout of one unit at full size through detailed routing and the finish
# stage, with the same settings and port budgets as synthesis. One layout of
# a small unit takes about an hour and 7 GB.
PNR_UNIT ?= seq
PNR_DIR  := $(BUILD_DIR)/pnr
pnr_flow  = $(FLOW) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(PNR_DIR)) \
  DESIGN_NAME=nkr_$(1) NKR_LAYERS=$(call synth_layers,$(1)) FLOW_VARIANT=pnr

pnr: $(FILELIST) flow_home
	@mkdir -p $(PNR_DIR)
	@rm -rf $(foreach d,logs objects reports results,$(PNR_DIR)/$(d)/asap7/nkr_$(PNR_UNIT)/pnr)
	@echo "layout of $(PNR_UNIT) at $(call synth_layers,$(PNR_UNIT)) layers"
	@/usr/bin/time -v -o $(PNR_DIR)/$(PNR_UNIT).time $(call pnr_flow,$(PNR_UNIT)) finish \
	  > $(PNR_DIR)/$(PNR_UNIT).log 2>&1 \
	  || { echo "layout of $(PNR_UNIT) failed, see $(PNR_DIR)/$(PNR_UNIT).log" >&2; exit 1; }
	@printf "%-6s %8s %9s %8s %7s %5s %8s %7s %7s\n" unit cells area_um2 setup_ps hold_ps drc \
	  power_mw wall_s peak_mb
	@python3 syn/pnr_row.py $(PNR_UNIT) $(PNR_DIR)/logs/asap7/nkr_$(PNR_UNIT)/pnr \
	  $(PNR_DIR)/$(PNR_UNIT).time | tee $(PNR_DIR)/$(PNR_UNIT).row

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
# Continuous integration
# ----------------------------------------------------------------------------
# ci makes the CI targets in one make, so that the short jobs of one target
# fill the cores that the long runs of another leave idle, and so that the
# unit runs shared by test and mutants run once. make -j starts the proofs
# first, then the long test runs, then the coverage runs, then the rest.
ci: $(FORMAL_CI:%=$(BUILD_DIR)/formal/%.result) $(call run_results,$(SLOW_RUNS)) \
    $(COVERAGE_RUNS:%=$(COVERAGE_DIR)/%/result) test coverage mutants formal-ci lint elab

# ----------------------------------------------------------------------------
# Housekeeping
# ----------------------------------------------------------------------------
clean:
	rm -rf $(BUILD_DIR)

FORCE:
