# ============================================================================
# elab.ys  Structural checks of the default build in Yosys
# ============================================================================
# Run from the repository root.

# ----------------------------------------------------------------------------
# Read and elaborate
# ----------------------------------------------------------------------------
read_slang -f rtl/nkr.f --top nkr_top -G NKR_ANTENNAS=64 -G NKR_LAYERS=16 -G NKR_PRBS=273 --allow-use-before-declare
hierarchy -check -top nkr_top
proc

# Flattened, so that loops and conflicting drivers across ports are found.
# The hierarchy that synthesis keeps is flattened here as well.
setattr -mod -unset keep_hierarchy
flatten

# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
check -assert -nolatches
scc -expect 0

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
stat
