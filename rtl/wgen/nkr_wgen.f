rtl/wgen/nkr_wgen_pre.v
rtl/wgen/nkr_wgen_in.v
rtl/wgen/nkr_wgen_row.v
rtl/wgen/nkr_wgen_wb.v
rtl/wgen/nkr_wgen_ld.v
rtl/wgen/nkr_wgen.v
