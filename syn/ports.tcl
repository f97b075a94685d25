# ============================================================================
# ports.tcl  Unit boundaries of the default build for ports.py
# ============================================================================
# Run from the repository root as yosys -c, with NKR_MACRO_LIBS and
# NKR_PORTS_JSON set.

yosys -import

foreach lib $::env(NKR_MACRO_LIBS) {
  read_liberty -lib $lib
}

read_slang -f rtl/nkr.f --top nkr_top -G NKR_ANTENNAS=64 -G NKR_LAYERS=16 -G NKR_PRBS=273 \
  -D SYNTHESIS -D NKR_ASAP7_MACROS --keep-hierarchy --compat=vcs --ignore-assertions \
  --allow-use-before-declare
hierarchy -check -top nkr_top
yosys proc

# Each unit becomes one flat module below nkr_top
foreach module [split [string trim [tee -q -s result.string select -list-mod =*]] "\n"] {
  if {[regexp {^nkr_[a-z]+\$nkr_top\.u_[a-z]+$} $module]} {
    setattr -mod -set keep_hierarchy 1 =[string map {[ \\[ ] \\]} $module]
  }
}
flatten
opt_clean

write_json $::env(NKR_PORTS_JSON)
