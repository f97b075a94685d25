# ============================================================================
# config.mk  OpenROAD flow settings for the arithmetic timing probes
# ============================================================================
# Used as DESIGN_CONFIG with PROBE set to one name of PROBE_NAMES.

PROBE_SOURCE_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# ----------------------------------------------------------------------------
# Probe table: module, parameters, stages as label:register-prefix
# ----------------------------------------------------------------------------
PROBE_NAMES = mul18 mul24 cmac cmac_fold add44 add24 fold44 csa16 csa16_fused cal relax \
              relax_split

probe_mul18_module       = nkr_probe_mul
probe_mul18_params       = A_WIDTH 18 B_WIDTH 18
probe_mul18_stages       = mul18x18:probe_product_

probe_mul24_module       = nkr_probe_mul
probe_mul24_params       = A_WIDTH 24 B_WIDTH 18
probe_mul24_stages       = mul24x18:probe_product_

probe_cmac_module        = nkr_probe_cmac
probe_cmac_params        = FOLD 0
probe_cmac_stages        = cmac_mul:probe_prod_ cmac_combine:probe_cprod_ cmac_acc44:probe_acc_

probe_cmac_fold_module   = nkr_probe_cmac
probe_cmac_fold_params   = FOLD 1
probe_cmac_fold_stages   = cmac_fold_mul:probe_prod_ cmac_fold_acc44:probe_acc_

probe_add44_module       = nkr_probe_add
probe_add44_params       = WIDTH 44
probe_add44_stages       = acc44:probe_sum_

probe_add24_module       = nkr_probe_add
probe_add24_params       = WIDTH 24
probe_add24_stages       = acc24:probe_sum_

probe_fold44_module      = nkr_probe_fold
probe_fold44_params      = WIDTH 44
probe_fold44_stages      = fold_acc44:probe_sum_

probe_csa16_module       = nkr_probe_csa16
probe_csa16_params       = FUSED 0
probe_csa16_stages       = csa16_compress:probe_save_s1,probe_carry_s1 csa16_cpa40:probe_total

probe_csa16_fused_module = nkr_probe_csa16
probe_csa16_fused_params = FUSED 1
probe_csa16_fused_stages = csa16_fused:probe_total

probe_cal_module         = nkr_probe_cal
probe_cal_params         = SUM_W 41 COEF_W 16 LANES 1
probe_cal_stages         = cal_mul41x16:probe_prod_ cal_round58:probe_out_

probe_relax_module       = nkr_probe_relax
probe_relax_params       = WIDTH 44 SPLIT 0
probe_relax_stages       = relax_acc44:probe_sum_ relax_chain:probe_chain_

probe_relax_split_module = nkr_probe_relax
probe_relax_split_params = WIDTH 44 SPLIT 1
probe_relax_split_stages = split_acc44:probe_sum_ split_chain:probe_chain_

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
PROBE ?= mul18

export PLATFORM           = asap7
export DESIGN_NAME        = $(probe_$(PROBE)_module)
export DESIGN_NICKNAME    = probe_$(PROBE)
export VERILOG_FILES      = $(PROBE_SOURCE_DIR)/$(DESIGN_NAME).v
export VERILOG_TOP_PARAMS = $(probe_$(PROBE)_params)
export PROBE_STAGES       = $(probe_$(PROBE)_stages)
export SDC_FILE           = $(PROBE_SOURCE_DIR)/probe.sdc

# ----------------------------------------------------------------------------
# Synthesis variants, chosen by FLOW_VARIANT
# ----------------------------------------------------------------------------
# The booth variant maps multipliers to Booth-encoded partial products.
probe_variant_noabc_args = -noabc
probe_variant_abc_args   =
probe_variant_booth_args = -noabc -booth

FLOW_VARIANT             ?= noabc
PROBE_SYNTH_ARGS         ?= $(probe_variant_$(FLOW_VARIANT)_args)
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = $(PROBE_SYNTH_ARGS)
export ADDER_MAP_FILE     =

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES)

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------
export CORE_UTILIZATION   = 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY      = 0.60
