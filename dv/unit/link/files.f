+incdir+rtl/include
-f rtl/common/common.f
-f rtl/link/nkr_link.f
dv/checkers/nkr_link_chk.sv
