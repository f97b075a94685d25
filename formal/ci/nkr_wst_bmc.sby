# ============================================================================
# nkr_wst_bmc.sby  Bounded CI proof of the weight-store reader ordering
# ============================================================================
# The harness and build of the full proof in ../wst, bounded at 12 cycles
# from reset instead of 16. Each cycle past 11 costs about five times the one
# before, so the limit leaves room for a machine loaded by the rest of CI.

[options]
mode bmc
depth 12
timeout 1500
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
../wst/nkr_wst_fv.sv
