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

.PHONY: all accept ci lint test elab coverage formal formal-ci mutants mutants-draw synth synth-ports synth-probe pnr pnr-report \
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
# so that short runs fill the end. SLOW_BUILDS holds the top-level builds of
# CI by their CPU time, and make ci starts these builds first. The lists
# hold measured figures and only set the order.
SLOW_TESTS  := accuracy tree_quad apb_core_reset tree_reset_drain tree_child_miss cover_dn_stall reconfig tree_order frame_wrap tree_child_reset cover_child_wait \
               tree_reset_recover tree_drop cover_dl_cut tree_stale_epoch tree_drop_data tree_crc_slot tree_crc che
SLOW_BUILDS := a16_l8_c4 a64_l16_c2 a16_l4_c2 a32_l8_c2 a128_l16_c1 a64_l16_c1 a16_l4_c1
runs_on      = $(foreach run,$(2),$(if $(filter $(1),$(word 2,$(subst /, ,$(run)))),$(run)))
SLOW_RUNS   := $(foreach test,$(SLOW_TESTS),$(filter $(test)/%,$(CI_RUNS)))
SLOW_RUNS   += $(foreach build,$(SLOW_BUILDS),$(filter-out $(SLOW_RUNS),$(call runs_on,$(build),$(CI_RUNS))))
CI_RUNS     := $(SLOW_RUNS) $(filter-out $(SLOW_RUNS),$(CI_RUNS))
ACCEPT_RUNS := $(patsubst accept/%,%,$(filter accept/%,$(RUNS)))
UNIT_TESTS  := $(patsubst dv/unit/%/,%,$(wildcard dv/unit/*/))

TEST_TIMEOUT ?= 900

# The full-size accept runs take up to 1,054 s of CPU time on a loaded machine
# (tree_quad_full), so they get a limit of their own.
ACCEPT_TIMEOUT ?= 3600
NUMPY_RESULT := $(BUILD_DIR)/test/numpy/result

run_results = $(1:%=$(BUILD_DIR)/test/%/result)
run_test    = $(word 1,$(subst /, ,$(1)))
runs_of     = $(foreach run,$(2),$(if $(filter $(1),$(call run_test,$(run))),$(run)))
run_build   = $(strip $(if $(filter $(call run_test,$(1)),$(UNIT_TESTS)), \
  $(BUILD_DIR)/unit/$(call run_test,$(1))/$(word 2,$(subst /, ,$(1))), \
  $(if $(filter $(1),$(COVERAGE_RUNS)),$(COVERAGE_DIR),$(BUILD_DIR))/top/$(word 2,$(subst /, ,$(1)))))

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

# A CI run of a coverage build (section Coverage) writes its coverage data as
# well, so that test and coverage share the run.
$(BUILD_DIR)/test/%/result: $$(call run_build,$$*)/build.log FORCE
	@rm -f $(@D)/coverage.dat $(@D)/coverage.dat.gz
	@$(if $(filter $*,$(COVERAGE_RUNS)),NKR_TEST_TIMEOUT=$(COVERAGE_TIMEOUT) \
	  NKR_RUN_ARGS=+verilator+coverage+file+$(@D)/coverage.dat) \
	  $(if $(filter $*,$(ACCEPT_RUNS)),NKR_TEST_TIMEOUT=$(ACCEPT_TIMEOUT)) \
	  dv/bin/run_test $* $(call run_build,$*) $(@D) $(KNOWN_FAILURES)
	@if [[ -f $(@D)/coverage.dat ]]; then gzip -f $(@D)/coverage.dat; fi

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
# serve the C++ files that the mutation leaves unchanged. A mutant build of
# wst took 18 s of CPU time and the whole build 125 s.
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
# The CI runs of the builds below run on a coverage build of each, for test
# and coverage alike. Every unit is placed in both, and only the two-chip
# build has its tree port in use. Instances of a module count as one, so a
# point is covered when any instance reaches it. The floors follow the
# requirements: 90% of lines and of branches, and every cover point of the
# bound checkers.
COVERAGE_BUILDS := a16_l4_c1 a16_l4_c2 a16_l8_c4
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
COVERAGE_DATA := $(COVERAGE_RUNS:%=$(BUILD_DIR)/test/%/coverage.dat.gz)

coverage: $(call run_results,$(COVERAGE_RUNS))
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
# size on its own and timed with the port budgets of nkr.sdc. The replicated
# modules of mac, gram, inv, che and dl are mapped once (syn/config.mk,
# Hierarchy). A unit may be run at fewer layers with SYNTH_LAYERS_<unit>,
# which keeps every datapath width. Units are listed small first.
SYNTH_UNITS ?= seq ing post wgen wst link dl che inv gram mac

SYNTH_DIR   := $(BUILD_DIR)/syn
SYNTH_ROWS  := $(SYNTH_UNITS:%=$(SYNTH_DIR)/rows/%)

synth_layers = $(or $(SYNTH_LAYERS_$(1)),16)
synth_flow   = $(FLOW) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(SYNTH_DIR)) \
  DESIGN_NAME=nkr_$(1) NKR_LAYERS=$(call synth_layers,$(1)) FLOW_VARIANT=l$(call synth_layers,$(1)) \
  NKR_SYNTH_HIER=1
synth_path   = $(abspath $(SYNTH_DIR))/$(2)/asap7/nkr_$(1)/l$(call synth_layers,$(1))
synth_report = $(call synth_path,$(1),reports)
synth_run    = $(call synth_flow,$(1)) run RUN_SCRIPT=$(CURDIR)/syn/$(2).tcl RUN_LOG_NAME_STEM=$(3)

# A unit without kept modules is timed flat from the flow's database. A unit
# with kept modules is split, each module is timed alone and leaves a timing
# model, and the unit is timed from its own level with the models. The
# models are made twice, the second time at the input slews that the first
# pass of the unit found at their pins.
synth_timing = \
  $(call synth_run,$(1),timing_module,1_split) && \
  modules=$$(cat $(call synth_path,$(1),objects)/hier/modules.txt) && \
  if [ -z "$$modules" ]; then \
    $(call synth_flow,$(1)) synth && $(call synth_run,$(1),timing,1_timing); \
  else \
    for pass in 1 2; do \
      for module in $$modules; do \
        $(call synth_run,$(1),timing_module,1_module_$$module) NKR_TIMING_MODULE=$$module || exit 1; \
      done && \
      $(call synth_run,$(1),timing,1_timing_$$pass) NKR_TIMING_PASS=$$pass || exit 1; \
    done; \
  fi

synth: $(SYNTH_ROWS)
	@printf "%-6s %6s %9s %8s %6s %12s %8s %8s %8s %8s %8s %8s %7s %8s %8s %7s %9s %8s\n" \
	  unit layers cells regs macros area_um2 raw_ps wns_ps reg_ps in_ps out_ps hold_ps failing \
	  hold_reg hold_bad buffers wall_s peak_mb
	@cat $(SYNTH_ROWS)

synth-%: $(SYNTH_DIR)/rows/%
	@cat $<

$(SYNTH_DIR)/rows/%: $(FILELIST) flow_home FORCE
	@mkdir -p $(@D)
	@rm -rf $(foreach d,logs objects reports results,$(call synth_path,$*,$(d)))
	@echo "synth $* at $(call synth_layers,$*) layers"
	@/usr/bin/time -v -o $(SYNTH_DIR)/$*.time $(call synth_flow,$*) \
	  $(call synth_path,$*,results)/1_2_yosys.v > $(SYNTH_DIR)/$*.log 2>&1 \
	  || { echo "synth $* failed, see $(SYNTH_DIR)/$*.log" >&2; exit 1; }
	@/usr/bin/time -v -o $(SYNTH_DIR)/$*.timing.time sh -c '$(call synth_timing,$*)' \
	  > $(SYNTH_DIR)/$*.timing.log 2>&1 \
	  || { echo "timing $* failed, see $(SYNTH_DIR)/$*.timing.log" >&2; exit 1; }
	@awk -F': ' '/Elapsed \(wall clock\)/ { n = split($$2, t, ":"); s = 0; \
	  for (i = 1; i <= n; i++) s = s * 60 + t[i]; wall += s } \
	  /Maximum resident/ && $$2 / 1024 > peak { peak = $$2 / 1024 } \
	  END { printf "%9.0f %8.0f\n", wall, peak }' $(SYNTH_DIR)/$*.time $(SYNTH_DIR)/$*.timing.time \
	  > $(SYNTH_DIR)/$*.cost
	@paste -d ' ' $(call synth_report,$*)/synth_row.txt $(SYNTH_DIR)/$*.cost > $@

# Unit ports driven through logic after their last register, which must be
# exactly the shared ports of syn/nkr.sdc, and every path through logic alone
# from an input to an output of a unit, which is allowed only from a request
# or grant of the weight-store loop to another. Lists both and fails on a
# difference or on a path outside the loop.
synth-ports: $(FILELIST) flow_home
	@mkdir -p $(SYNTH_DIR)
	@NKR_MACRO_LIBS="$(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fake*.lib)" \
	  NKR_PORTS_JSON=$(SYNTH_DIR)/ports.json \
	  $(YOSYS) -q -l $(SYNTH_DIR)/ports.log -c syn/ports.tcl
	@rm -f $(SYNTH_DIR)/paths.txt; status=0; python3 syn/ports.py $(SYNTH_DIR)/ports.json syn/nkr.sdc $(SYNTH_DIR)/paths.txt \
	  > $(SYNTH_DIR)/ports.txt || status=1; \
	  echo "synth-ports: $$(wc -l < $(SYNTH_DIR)/ports.txt) shared ports, compared with syn/nkr.sdc"; \
	  echo "synth-ports: $$(wc -l < $(SYNTH_DIR)/paths.txt) input-to-output paths through logic," \
	    "$$(grep -c 'outside the loop' $(SYNTH_DIR)/paths.txt) outside the weight-store loop"; \
	  cat $(SYNTH_DIR)/paths.txt; exit $$status

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# One unit, or one replicated module of a unit, through detailed routing and
# the finish stage, with the settings and port budgets of synthesis, at the
# build PNR_BUILD (antennas_layers_prbs). A unit too large for one run is laid
# out at the smallest legal build, 16_4_2, and a unit that keeps 16 lanes at
# every build by its largest replicated module. One layout of about 25,000
# cells takes an hour or more and up to 9 GB in detailed routing.
PNR_UNIT   ?= seq
PNR_BUILD  ?= 64_16_273
PNR_CORES  ?= 3
PNR_DIR    := $(BUILD_DIR)/pnr
PNR_NAME   := $(PNR_UNIT)_$(PNR_BUILD)

# A replicated module is laid out as PNR_UNIT=<unit>_<module>, on the module
# itself (PNR_TOP_<name> with the parameters PNR_PARAMS_<name>) or on a top
# of its own in syn/pnr_<name>.v, which is added to the file list. The tops
# of link_rx and link_tx rename the line ports to the chip ports of link, so
# that they get the chip budgets.
PNR_TOP_che_dsp_lane     := nkr_che_dsp_lane
PNR_TOP_che_est_comp     := nkr_che_est_comp
PNR_TOP_che_resid_scale  := nkr_che_resid_scale
PNR_TOP_dl_lane          := nkr_dl_lane
PNR_TOP_gram_cmac        := nkr_gram_cmac
PNR_PARAMS_gram_cmac     := DIAG 0
PNR_TOP_mac_cmac         := nkr_mac_cmac
PNR_TOP_inv_stage        := nkr_inv_stage
PNR_PARAMS_inv_stage      = N $(pnr_layers) ROW_W $(PNR_ROW_W_$(pnr_layers)) GRP_W $(PNR_GRP_W_$(pnr_layers))
PNR_TOP_inv_upd          := nkr_inv_upd

# Self-contained stages of a unit
PNR_TOP_gram_read        := nkr_gram_read
PNR_TOP_ing_align        := nkr_ing_align
PNR_TOP_ing_fifo         := nkr_ing_fifo
PNR_TOP_ing_frame        := nkr_ing_frame
PNR_TOP_mac_round        := nkr_mac_round
PNR_TOP_post_merge       := nkr_post_merge
PNR_TOP_post_pack        := nkr_post_pack
PNR_TOP_post_scale       := nkr_post_scale
PNR_TOP_wgen_in          := nkr_wgen_in
PNR_TOP_wgen_ld          := nkr_wgen_ld
PNR_TOP_wgen_row         := nkr_wgen_row
PNR_TOP_wgen_wb          := nkr_wgen_wb

# Row and group index widths of inv by layers, as nkr_inv derives them
PNR_ROW_W_4  := 2
PNR_ROW_W_8  := 3
PNR_ROW_W_16 := 4
PNR_GRP_W_4  := 1
PNR_GRP_W_8  := 2
PNR_GRP_W_16 := 3

pnr_build   = $(subst _, ,$(PNR_BUILD))
pnr_layers  = $(word 2,$(pnr_build))
pnr_top     = $(or $(PNR_TOP_$(PNR_UNIT)),$(if $(pnr_wrapper),pnr_$(PNR_UNIT),nkr_$(PNR_UNIT)))
pnr_wrapper = $(wildcard syn/pnr_$(PNR_UNIT).v)
pnr_files   = $(if $(pnr_wrapper),NKR_FILELIST=$(abspath $(PNR_DIR)/$(PNR_NAME).f))
pnr_flow    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile NUM_CORES=$(PNR_CORES) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(PNR_DIR)) \
  DESIGN_NAME=$(pnr_top) DESIGN_NICKNAME=$(pnr_top) FLOW_VARIANT=$(PNR_BUILD) \
  NKR_ANTENNAS=$(word 1,$(pnr_build)) NKR_LAYERS=$(word 2,$(pnr_build)) \
  NKR_PRBS=$(word 3,$(pnr_build)) $(pnr_files) \
  $(if $(pnr_wrapper),NKR_PARAMS=,$(if $(PNR_PARAMS_$(PNR_UNIT)),NKR_PARAMS="$(PNR_PARAMS_$(PNR_UNIT))"))
pnr_subdirs = $(foreach d,logs objects reports results,$(PNR_DIR)/$(d)/asap7/$(pnr_top)/$(PNR_BUILD))

pnr: $(FILELIST) flow_home
	@[[ $(words $(pnr_build)) -eq 3 ]] || { echo "PNR_BUILD $(PNR_BUILD) is not antennas_layers_prbs" >&2; exit 1; }
	@mkdir -p $(PNR_DIR)
	@rm -rf $(foreach d,$(pnr_subdirs),$(d)/[2-6]_* $(d)/6_corners.txt)
	@$(if $(pnr_wrapper),printf -- '-f $(FILELIST)\n$(pnr_wrapper)\n' > $(PNR_DIR)/$(PNR_NAME).f)
	@echo "layout of $(PNR_UNIT) ($(pnr_top)) at build $(PNR_BUILD)"
	@/usr/bin/time -v -o $(PNR_DIR)/$(PNR_NAME).time $(pnr_flow) finish > $(PNR_DIR)/$(PNR_NAME).log 2>&1 \
	  || { echo "layout of $(PNR_NAME) failed, see $(PNR_DIR)/$(PNR_NAME).log" >&2; exit 1; }
	@$(MAKE) --no-print-directory pnr-report

# Corner report and table row of a finished layout
pnr-report: flow_home
	@$(pnr_flow) run RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl RUN_LOG_NAME_STEM=6_corners \
	  > $(PNR_DIR)/$(PNR_NAME).corners.log 2>&1 \
	  || { echo "corner report of $(PNR_NAME) failed, see $(PNR_DIR)/$(PNR_NAME).corners.log" >&2; exit 1; }
	@python3 syn/pnr_row.py $(PNR_UNIT) $(PNR_BUILD) $(PNR_DIR)/logs/asap7/$(pnr_top)/$(PNR_BUILD) \
	  $(PNR_DIR)/reports/asap7/$(pnr_top)/$(PNR_BUILD) $(PNR_DIR)/$(PNR_NAME).time \
	  | tee $(PNR_DIR)/$(PNR_NAME).row

# Cell count after synthesis, to choose the build of a layout. The flow
# redoes the synthesis for make pnr only where a source or the SDC is newer.
pnr-size: $(FILELIST) flow_home
	@mkdir -p $(PNR_DIR)
	@rm -rf $(pnr_subdirs)
	@$(if $(pnr_wrapper),printf -- '-f $(FILELIST)\n$(pnr_wrapper)\n' > $(PNR_DIR)/$(PNR_NAME).f)
	@/usr/bin/time -v -o $(PNR_DIR)/$(PNR_NAME).synth.time $(pnr_flow) synth \
	  > $(PNR_DIR)/$(PNR_NAME).synth.log 2>&1 \
	  || { echo "synthesis of $(PNR_NAME) failed, see $(PNR_DIR)/$(PNR_NAME).synth.log" >&2; exit 1; }
	@python3 syn/pnr_row.py --size $(PNR_UNIT) $(PNR_BUILD) \
	  $(PNR_DIR)/reports/asap7/$(pnr_top)/$(PNR_BUILD)/synth_stat.txt $(PNR_DIR)/$(PNR_NAME).synth.time \
	  | tee $(PNR_DIR)/$(PNR_NAME).size

# Table rows of every finished layout in the build folder
pnr-rows:
	@python3 syn/pnr_row.py --rows $(PNR_DIR)

# ----------------------------------------------------------------------------
# Gate-level checks (outside CI)
# ----------------------------------------------------------------------------
# nkr_top is synthesized at GATE_BUILD in one Yosys run of the flow, with
# each unit and each replicated module of syn/config.mk kept as a level of
# hierarchy (NKR_SYNTH_HIER), so that Yosys maps one unit at a time. Flat, it
# did not leave Yosys' first passes within 4 GB. The flow stops after Yosys.
#
# The units of GATE_UNITS stay gates and the others are swapped back to RTL
# in the netlist, to fit a simulator's memory. gate-sim runs GATE_TEST of
# tb_top on the netlist in Verilator, with the cells' Liberty functions
# written out by Yosys, the RAM macro models of dv/models and none of the
# bound checkers, which need the RTL hierarchy. gate-x starts the netlist
# from X in Icarus with the PDK's cell models and checks the control outputs
# after both resets.
GATE_BUILD      ?= 16_4_2
GATE_TEST       ?= gate_smoke
GATE_SEED       ?= 1
GATE_OPT        ?= -O1
GATE_ALL_UNITS  := seq ing che wst gram inv wgen mac post dl link
GATE_UNITS      ?= $(GATE_ALL_UNITS)
GATE_RTL_UNITS   = $(filter-out $(GATE_UNITS),$(GATE_ALL_UNITS))
GATE_DIR        := $(BUILD_DIR)/gate/$(GATE_BUILD)
GATE_CELLS      := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_LIBS        = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_CELL_LIBS   = $(addprefix $(GATE_LIBS)/asap7sc7p5t_,AO_RVT_TT_nldm_211120.lib.gz \
  INVBUF_RVT_TT_nldm_220122.lib.gz OA_RVT_TT_nldm_211120.lib.gz SEQ_RVT_TT_nldm_220123.lib \
  SIMPLE_RVT_TT_nldm_211120.lib.gz)
GATE_MACROS      = $(basename $(notdir $(wildcard dv/models/*.v)))
GATE_TOP         = $(GATE_DIR)/flow/results/asap7/nkr_top/$(GATE_BUILD)/1_2_yosys.v
GATE_STAT        = $(GATE_DIR)/flow/reports/asap7/nkr_top/$(GATE_BUILD)/synth_stat.txt
gate_build       = $(subst _, ,$(GATE_BUILD))
gate_params      = NKR_ANTENNAS=$(word 1,$(gate_build)) NKR_LAYERS=$(word 2,$(gate_build)) \
  NKR_PRBS=$(word 3,$(gate_build))

# Cells of the netlist and of each kept module, from the flow's statistics
gate-netlist: $(GATE_TOP)
	@sed -n '/^=== design hierarchy ===/,/ wires$$/p' $(GATE_STAT) | grep -E '^ +[0-9]+ +[0-9.E+]+ +[a-z]'
	@awk -F': ' '/Elapsed \(wall clock\)/ { wall = $$2 } /Maximum resident/ \
	  { printf "synthesis of nkr_top: %s wall, %.0f MB peak\n", wall, $$2 / 1024 }' $(GATE_DIR)/synth.time

$(GATE_TOP): $(FILELIST) syn/config.mk | flow_home
	@mkdir -p $(GATE_DIR)
	@echo "synthesis of nkr_top at build $(GATE_BUILD)"
	@/usr/bin/time -v -o $(GATE_DIR)/synth.time $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  NUM_CORES=2 DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(GATE_DIR)/flow) \
	  DESIGN_NAME=nkr_top FLOW_VARIANT=$(GATE_BUILD) $(gate_params) NKR_SYNTH_HIER=1 \
	  $(abspath $@) > $(GATE_DIR)/synth.log 2>&1 \
	  || { echo "synthesis of nkr_top failed, see $(GATE_DIR)/synth.log" >&2; exit 1; }

# Every macro of the netlist needs a model in dv/models
gate-models: $(GATE_TOP)
	@for macro in $$(grep -ohE '\<fake(ram|regfile)[0-9a-z_]+' $< | sort -u); do test -f dv/models/$$macro.v \
	  || { echo "no simulation model dv/models/$$macro.v" >&2; exit 1; }; done

# The unit list is kept in a file that changes only with it, so that a
# change rebuilds the netlists
$(GATE_DIR)/units.txt: FORCE
	@mkdir -p $(@D)
	@echo "gates: $(GATE_UNITS); RTL: $(GATE_RTL_UNITS)" | cmp -s - $@ \
	  || echo "gates: $(GATE_UNITS); RTL: $(GATE_RTL_UNITS)" > $@

# A unit kept as RTL takes the place of its gates under the same instance
# name (dv/gate/gate_units.pl). For Verilator it takes the build parameters,
# which nkr_link does not have (PINNOTFOUND), and for Icarus none. Every
# module of the netlist for Verilator is a file of its own in a library
# directory and every kept module a hierarchical block, verilated once
# however many copies it has, because the netlist does not fit in memory
# flat. Its cells are the Liberty functions written out by Yosys.
$(GATE_DIR)/sim/netlist/nkr_top.v: $(GATE_TOP) $(GATE_DIR)/units.txt dv/gate/gate_units.pl
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@perl dv/gate/gate_units.pl --split $(@D) "$(GATE_RTL_UNITS)" "$(gate_params)" < $(GATE_TOP) > /dev/null
	@{ echo '`verilator_config'; for file in $(@D)/*.v; do module=$$(basename $$file .v); \
	  [[ $$module == nkr_top ]] || echo "hier_block -module \"$$module\""; done; } > $(GATE_DIR)/sim/hier.vlt

$(GATE_DIR)/sim/cells.v: | flow_home
	@mkdir -p $(@D)
	@$(YOSYS) -q -l $(GATE_DIR)/sim/cells.log -p " \
	  $(foreach lib,$(GATE_CELL_LIBS),read_liberty -ignore_miss_func $(lib);) write_verilog -noattr $@"

# Sources of both checks besides the netlist
gate_rtl    = $(if $(GATE_RTL_UNITS),-f rtl/common/common.f $(foreach unit,$(GATE_RTL_UNITS),-f rtl/$(unit)/nkr_$(unit).f))
gate_models = $(wildcard dv/models/*.v)

# The netlist is verilated into a library with its kept modules as
# hierarchical blocks, and tb_top is built on that library, because the
# blocks cannot be verilated with --timing next to the testbench's package.
# Verilator runs the blocks' make itself while it holds the whole netlist in
# memory, so it is given a make that does nothing and they are made after it
# exits.
gate-sim: gate-models $(GATE_DIR)/sim/netlist/nkr_top.v $(GATE_DIR)/sim/cells.v
	@printf '`include "%s.svh"\n\ntask automatic nkr_run_test(string name);\n  case (name)\n    "%s": test_%s();\n    default: $$display("FAIL tb_top: no test named %%s", name);\n  endcase\nendtask\n' \
	  $(GATE_TEST) $(GATE_TEST) $(GATE_TEST) > $(GATE_DIR)/sim/nkr_tests.svh
	@{ echo "+incdir+rtl/include"; echo "+define+NKR_ASAP7_MACROS"; echo "-y $(GATE_DIR)/sim/netlist"; echo "$(GATE_DIR)/sim/netlist/nkr_top.v"; \
	  echo "$(GATE_DIR)/sim/cells.v"; echo "$(gate_rtl)"; printf '%s\n' $(gate_models); } > $(GATE_DIR)/sim/lib.f
	@echo "gate-level build of nkr_top at $(GATE_BUILD), gates: $(GATE_UNITS)"
	@rm -rf $(GATE_DIR)/sim/lib $(GATE_DIR)/sim/obj
	@MAKE=true /usr/bin/time -v -o $(GATE_DIR)/sim/plan.time $(VERILATOR) --cc --lib-create nkr_top --hierarchical \
	  --assert -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND --x-assign unique --x-initial unique \
	  --timescale 1ns/1ps --output-split-cfuncs 1000 --top-module nkr_top -Mdir $(GATE_DIR)/sim/lib \
	  $(GATE_DIR)/sim/hier.vlt -f $(GATE_DIR)/sim/lib.f > $(GATE_DIR)/sim/build.log 2>&1 \
	  && /usr/bin/time -v -o $(GATE_DIR)/sim/lib.time make -C $(GATE_DIR)/sim/lib -f Vnkr_top_hier.mk \
	  hier_verilation >> $(GATE_DIR)/sim/build.log 2>&1 \
	  && /usr/bin/time -v -o $(GATE_DIR)/sim/lib_compile.time make -j 2 -C $(GATE_DIR)/sim/lib -f Vnkr_top.mk \
	  OPT_FAST=$(GATE_OPT) >> $(GATE_DIR)/sim/build.log 2>&1 \
	  || { echo "gate-level build failed, see $(GATE_DIR)/sim/build.log" >&2; exit 1; }
	@{ grep -v -e '^+define+NKR_TOP_BINDS' -e '^dv/checkers/' dv/top/common/tb.f; \
	  echo "+incdir+dv/gate"; echo "+incdir+$(GATE_DIR)/sim"; echo "dv/gate/nkr_gate_binds.sv"; \
	  echo "$(GATE_DIR)/sim/lib/nkr_top.sv"; } > $(GATE_DIR)/sim/tb.f
	@echo "build of tb_top on the netlist"
	@libs="$$(find $(abspath $(GATE_DIR))/sim/lib -name 'lib*.a' | sort)"; \
	  /usr/bin/time -v -o $(GATE_DIR)/sim/build.time $(VERILATOR) --cc --exe --main --timing --assert \
	  -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND --x-assign unique --x-initial unique --timescale 1ns/1ps \
	  --output-split-cfuncs 1000 -CFLAGS -I$(CURDIR) --top-module tb_top -Mdir $(GATE_DIR)/sim/obj -o tb \
	  $(foreach param,$(gate_params),-G$(param)) -GCHIPS=1 -f $(GATE_DIR)/sim/tb.f $$libs $$libs \
	  >> $(GATE_DIR)/sim/build.log 2>&1 \
	  && /usr/bin/time -v -o $(GATE_DIR)/sim/compile.time make -j 2 -C $(GATE_DIR)/sim/obj -f Vtb_top.mk \
	  -f $(CURDIR)/dv/top/common/tb_compile.mk >> $(GATE_DIR)/sim/build.log 2>&1 \
	  || { echo "gate-level build failed, see $(GATE_DIR)/sim/build.log" >&2; exit 1; }
	@/usr/bin/time -v -o $(GATE_DIR)/sim/run.time $(GATE_DIR)/sim/obj/tb +test=$(GATE_TEST) +seed=$(GATE_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED) > $(GATE_DIR)/sim/run.log 2>&1; code=$$?; \
	  if [[ $$code -eq 0 ]] && ! grep -q -e '^FAIL' -e '%Error' $(GATE_DIR)/sim/run.log \
	    && grep -q -E '^PASS (tb_)?$(GATE_TEST)( |$$)' $(GATE_DIR)/sim/run.log; \
	  then echo "PASS gate-sim $(GATE_TEST):$(GATE_BUILD):$(GATE_SEED)"; \
	  else echo "FAIL gate-sim $(GATE_TEST):$(GATE_BUILD):$(GATE_SEED) (exit code $$code, see $(GATE_DIR)/sim/run.log)"; \
	  exit 1; fi
	@awk -F': ' '/Elapsed \(wall clock\)/ { wall = $$2 } /Maximum resident/ \
	  { step = FILENAME; sub(/.*\//, "", step); sub(/\.time$$/, "", step); \
	  printf "%-12s %10s wall %7.0f MB peak\n", step, wall, $$2 / 1024 }' \
	  $(foreach step,plan lib lib_compile build compile run,$(GATE_DIR)/sim/$(step).time)

# Icarus cannot read the RTL, whose port lists take their widths from
# headers included after them, so the RTL units are written out by Yosys
# after elaboration, with their flops as plain registers and no initial
# values, and take no parameters in the netlist.
$(GATE_DIR)/x/nkr_top_x.v: $(GATE_TOP) $(GATE_DIR)/units.txt dv/gate/gate_units.pl
	@mkdir -p $(@D)
	@perl dv/gate/gate_units.pl "$(GATE_RTL_UNITS)" "" < $(GATE_TOP) > $@

$(GATE_DIR)/x/rtl_%.v: $(FILELIST)
	@mkdir -p $(@D)
	@$(YOSYS) -q -l $(GATE_DIR)/x/rtl_$*.log -p " \
	  $(foreach lib,$(GATE_MACROS),read_liberty -lib $(GATE_LIBS)/$(lib).lib;) \
	  read_slang -D SYNTHESIS -D NKR_ASAP7_MACROS --ignore-assertions --allow-use-before-declare \
	  -f $(FILELIST) --top nkr_$* $(foreach param,$(gate_params),-G $(param)) \
	  $(GATE_MACROS:%=--blackboxed-module %); \
	  setattr -unset init; hierarchy -top nkr_$*; proc; flatten; bmuxmap; demuxmap; bwmuxmap; \
	  opt_clean; write_verilog -noattr -selected $@" \
	  || { echo "Yosys failed on $*, see $(GATE_DIR)/x/rtl_$*.log" >&2; exit 1; }

$(GATE_DIR)/x/nkr_rtl_units.v: $(GATE_RTL_UNITS:%=$(GATE_DIR)/x/rtl_%.v) $(GATE_DIR)/units.txt
	@cat $(filter %.v,$^) /dev/null > $@

# The PDK's cell models, whose flops start at X, and no initial values
gate-x: gate-models $(GATE_DIR)/x/nkr_top_x.v $(GATE_DIR)/x/nkr_rtl_units.v
	@echo "gate-level X check at $(GATE_BUILD), gates: $(GATE_UNITS)"
	@/usr/bin/time -v -o $(GATE_DIR)/x/build.time iverilog -g2012 -o $(GATE_DIR)/x/tb_gate_x -s tb_gate_x \
	  $(GATE_DIR)/x/nkr_top_x.v $(GATE_DIR)/x/nkr_rtl_units.v $(gate_models) \
	  $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v dv/gate/tb_gate_x.v \
	  > $(GATE_DIR)/x/build.log 2>&1 \
	  || { echo "gate-level X build failed, see $(GATE_DIR)/x/build.log" >&2; exit 1; }
	@/usr/bin/time -v -o $(GATE_DIR)/x/run.time vvp -n $(GATE_DIR)/x/tb_gate_x > $(GATE_DIR)/x/run.log 2>&1; \
	  code=$$?; grep -e '^PASS' -e '^FAIL' $(GATE_DIR)/x/run.log; \
	  [[ $$code -eq 0 ]] && ! grep -q '^FAIL' $(GATE_DIR)/x/run.log && grep -q '^PASS gate_x' $(GATE_DIR)/x/run.log \
	  || { echo "FAIL gate-x (exit code $$code, see $(GATE_DIR)/x/run.log)"; exit 1; }
	@awk -F': ' '/Elapsed \(wall clock\)/ { wall = $$2 } /Maximum resident/ \
	  { printf "%-8s %10s wall %7.0f MB peak\n", FILENAME ~ /build/ ? "build" : "run", wall, $$2 / 1024 }' \
	  $(GATE_DIR)/x/build.time $(GATE_DIR)/x/run.time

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
# runs shared by test, coverage and mutants run once. make -j starts the
# proofs first, then the top-level builds, then the test runs longest first,
# then the rest.
ci: $(FORMAL_CI:%=$(BUILD_DIR)/formal/%.result) \
    $(foreach build,$(SLOW_BUILDS),$(call run_build,$(firstword $(call runs_on,$(build),$(CI_RUNS))))/build.log) \
    $(call run_results,$(SLOW_RUNS)) test coverage mutants formal-ci lint elab

# ----------------------------------------------------------------------------
# Housekeeping
# ----------------------------------------------------------------------------
clean:
	rm -rf $(BUILD_DIR)

FORCE:
