+incdir+rtl/include
+incdir+dv/top/common
-f rtl/nkr.f
-f dv/top/common/tb.f
