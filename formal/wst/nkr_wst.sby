# ============================================================================
# nkr_wst.sby  Bounded proof of the weight-store reader ordering
# ============================================================================
# Build of 8 antennas, 1 layer and 4 PRBs: 10 slots, 2 bundles a generation,
# 4 generation contexts and 2 pin contexts. Bounded at 16 cycles from reset.
# Run from this folder with the work folder outside the repository, e.g.
#   sby -f nkr_wst.sby -d ../../build/formal/wst

[options]
mode bmc
depth 16
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --allow-use-before-declare -I . nkr_ram_sp.v nkr_ram_1r1w.v nkr_wst_prio.v nkr_wst_cam.v nkr_wst_slot.v nkr_wst_ctx.v nkr_wst_load.v nkr_wst_scan.v nkr_wst_pin.v nkr_wst_hold.v nkr_wst_ctl.v nkr_wst_arb.v nkr_wst.v nkr_wst_fv.sv --top nkr_wst_fv
prep -top nkr_wst_fv

[files]
../../rtl/include/nkr_defs.vh
../../rtl/include/nkr_build.vh
../../rtl/common/nkr_ram_sp.v
../../rtl/common/nkr_ram_1r1w.v
../../rtl/wst/nkr_wst_prio.v
../../rtl/wst/nkr_wst_cam.v
../../rtl/wst/nkr_wst_slot.v
../../rtl/wst/nkr_wst_ctx.v
../../rtl/wst/nkr_wst_load.v
../../rtl/wst/nkr_wst_scan.v
../../rtl/wst/nkr_wst_pin.v
../../rtl/wst/nkr_wst_hold.v
../../rtl/wst/nkr_wst_ctl.v
../../rtl/wst/nkr_wst_arb.v
../../rtl/wst/nkr_wst.v
nkr_wst_fv.sv
