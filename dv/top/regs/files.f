+incdir+rtl/include
-f rtl/nkr.f
-f dv/top/common/tb.f
