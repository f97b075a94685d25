# ============================================================================
# config.mk  OpenROAD flow settings for Nekkar-MIMO on ASAP7
# ============================================================================
# Used as DESIGN_CONFIG from the repository root. DESIGN_NAME and the build
# parameters can be set on the make command line, for example
#   DESIGN_NAME=nkr_top NKR_ANTENNAS=16 NKR_LAYERS=4

NKR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
DESIGN_NAME  ?= nkr_top
NKR_ANTENNAS ?= 64
NKR_LAYERS   ?= 16
NKR_PRBS     ?= 273
NKR_PARAMS   ?= NKR_ANTENNAS $(NKR_ANTENNAS) NKR_LAYERS $(NKR_LAYERS) NKR_PRBS $(NKR_PRBS)
NKR_FILELIST ?= $(NKR_ROOT)/rtl/nkr.f

export PLATFORM           = asap7
export DESIGN_NAME
export DESIGN_NICKNAME   ?= $(DESIGN_NAME)
export VERILOG_TOP_PARAMS = $(NKR_PARAMS)
export SDC_FILE           = $(NKR_ROOT)/syn/nkr.sdc

# Sources and include folders from the file list, nested lists expanded.
# Paths in the lists are relative to the repository root.
NKR_FLIST_AWK = \
  function expand(name, line, words, count, i) { \
    if ((getline line < name) < 0) { print "missing-file-list:" name; return } \
    do { \
      sub("//.*", "", line); \
      count = split(line, words); \
      for (i = 1; i <= count; i++) { \
        if (words[i] == "-f") { i++; expand(root "/" words[i]) } \
        else if (words[i] ~ /^\+incdir\+/) { sub(/^\+incdir\+/, "", words[i]); print "+" root "/" words[i] } \
        else { print root "/" words[i] } \
      } \
    } while ((getline line < name) > 0); \
    close(name) \
  } \
  BEGIN { expand(ARGV[1]); exit }

NKR_FLIST := $(shell awk -v root=$(NKR_ROOT) '$(NKR_FLIST_AWK)' $(NKR_FILELIST))

ifneq ($(filter missing-file-list:%,$(NKR_FLIST)),)
  $(error Design file list not found: $(patsubst missing-file-list:%,%,$(filter missing-file-list:%,$(NKR_FLIST))))
endif

export VERILOG_FILES        = $(filter-out +%,$(NKR_FLIST))
export VERILOG_INCLUDE_DIRS = $(patsubst +%,%,$(filter +%,$(NKR_FLIST)))

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# ANSI port lists take their widths from the localparam headers, which are
# included in the module body after the port list.
export SYNTH_SLANG_ARGS   = --allow-use-before-declare

export VERILOG_DEFINES    = -D NKR_ASAP7_MACROS
export ADDER_MAP_FILE     =

# Yosys turns the case tables of che (divide and modulo, 4,608 bits) and inv
# (reciprocal square root, 5,632 bits) into ROMs, which are mapped to gates
# but still counted against the memory limit, so the limit is raised to the
# largest table for the units that hold them.
ifneq ($(filter nkr_top nkr_che nkr_inv,$(DESIGN_NAME)),)
  export SYNTH_MEMORY_MAX_BITS = 5632
endif

# RAM macros the RAM wrapper can map to. The PDK ships no GDS for them.
NKR_MACROS ?= fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64 \
              fakeram7_256x32 fakeram7_256x34 fakeram_256x128 \
              fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(NKR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(NKR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Hierarchy
# ----------------------------------------------------------------------------
# slang gives every instance its own module, so a replicated block would be
# synthesized and mapped once per copy, and mac, gram and inv do not finish
# flat. The identical instances of the modules listed for a unit are merged
# into one module before synthesis (canonicalize.tcl), and that module is
# kept as a level of hierarchy and mapped once. The rest of the unit is
# flattened.
#
# ABC maps each module with no required time, and its area recovery then
# slows every path of the module down to the longest one, so one over-long
# path gives rippled carry chains and slow multiplies in unrelated stages
# (make synth-probe, relax). A kept module is relaxed only to its own
# longest path. Submodules other than these stay flattened, because a path
# that crosses a kept boundary through logic could be relaxed on both sides.
#
# make synth sets NKR_SYNTH_HIER. The layout and gate-level targets still
# synthesize without shared modules, as their runs so far were made.
#
# che's accumulator has one instance and is kept to give it an ABC run of its
# own. Flattened into che, the select of its RAM read hold reached 1,664
# loads through a chain of 30 buffers. A kept module must not hold another
# kept module, because timing_module.tcl times each one from its own file.
NKR_SYNTH_HIER ?= 0

nkr_shared_nkr_mac  = nkr_mac_cmac nkr_mac_csa
nkr_shared_nkr_gram = nkr_gram_cmac
nkr_shared_nkr_inv  = nkr_inv_stage
nkr_shared_nkr_dl   = nkr_dl_lane
nkr_shared_nkr_che  = nkr_che_est_comp nkr_che_resid_scale nkr_che_dsp_lane nkr_che_acc

# The gate-level netlist of nkr_top keeps every unit as well (make gate-netlist)
nkr_shared_nkr_top  = $(addprefix nkr_,seq ing che wst gram inv wgen mac post dl link) \
                      $(foreach unit,mac gram inv dl che,$(nkr_shared_nkr_$(unit)))

ifeq ($(NKR_SYNTH_HIER),1)
  export SYNTH_CANONICALIZE_TCL = $(NKR_ROOT)/syn/canonicalize.tcl
  export NKR_SHARED_MODULES     = $(nkr_shared_$(DESIGN_NAME))
endif

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Clock tree
# ----------------------------------------------------------------------------
# Gives the unit-port delays of nkr.sdc against the built tree, before the
# hold repair of the clock tree stage (nkr.sdc, Budgets).
export PRE_CTS_TCL = $(NKR_ROOT)/syn/pnr_cts.tcl

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
# A stage with many port bits for its cells needs a die whose edge holds a
# pin position for each bit. At 40 % the die of wgen_ld (7,020 bits for
# 3,767 cells) had 1,240 positions and that of gram_read (2,989 bits) 2,860,
# and pin placement stopped on both. The positions grow with the square root
# of the die area, so these two get the utilization that gives about 10 %
# more positions than bits.
NKR_PIN_UTILIZATION_nkr_wgen_ld   = 1
NKR_PIN_UTILIZATION_nkr_gram_read = 30

export CORE_UTILIZATION ?= $(or $(NKR_PIN_UTILIZATION_$(DESIGN_NAME)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2
