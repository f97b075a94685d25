rtl/wst/nkr_wst_prio.v
rtl/wst/nkr_wst_cam.v
rtl/wst/nkr_wst_slot.v
rtl/wst/nkr_wst_ctx.v
rtl/wst/nkr_wst_load.v
rtl/wst/nkr_wst_scan.v
rtl/wst/nkr_wst_pin.v
rtl/wst/nkr_wst_hold.v
rtl/wst/nkr_wst_ctl.v
rtl/wst/nkr_wst_arb.v
rtl/wst/nkr_wst.v
