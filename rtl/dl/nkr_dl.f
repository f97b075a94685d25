rtl/dl/nkr_dl_in.v
rtl/dl/nkr_dl_run.v
rtl/dl/nkr_dl_lane.v
rtl/dl/nkr_dl_out.v
rtl/dl/nkr_dl.v
