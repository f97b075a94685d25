# ============================================================================
# nkr_wst_ind.sby  k-induction attempt at the weight-store ordering proof
# ============================================================================
# The harness and build of ../nkr_wst.sby by k-induction at depth 10, limited to 20
# minutes. It sits below the folder that make formal reads, because it has
# not decided every property (known issues, section 4).

[options]
mode prove
depth 10
timeout 1200
multiclock off

[engines]
smtbmc yices

[script]
read_slang --allow-use-before-declare -I . nkr_ram_sp.v nkr_ram_1r1w.v nkr_wst_prio.v nkr_wst_cam.v nkr_wst_slot.v nkr_wst_ctx.v nkr_wst_load.v nkr_wst_scan.v nkr_wst_pin.v nkr_wst_hold.v nkr_wst_ctl.v nkr_wst_arb.v nkr_wst.v nkr_wst_fv.sv --top nkr_wst_fv
prep -top nkr_wst_fv

[files]
../../../rtl/include/nkr_defs.vh
../../../rtl/include/nkr_build.vh
../../../rtl/common/nkr_ram_sp.v
../../../rtl/common/nkr_ram_1r1w.v
../../../rtl/wst/nkr_wst_prio.v
../../../rtl/wst/nkr_wst_cam.v
../../../rtl/wst/nkr_wst_slot.v
../../../rtl/wst/nkr_wst_ctx.v
../../../rtl/wst/nkr_wst_load.v
../../../rtl/wst/nkr_wst_scan.v
../../../rtl/wst/nkr_wst_pin.v
../../../rtl/wst/nkr_wst_hold.v
../../../rtl/wst/nkr_wst_ctl.v
../../../rtl/wst/nkr_wst_arb.v
../../../rtl/wst/nkr_wst.v
../nkr_wst_fv.sv
