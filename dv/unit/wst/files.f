+incdir+rtl/include
-f rtl/common/common.f
-f rtl/wst/nkr_wst.f
dv/checkers/nkr_wst_chk.sv
dv/unit/wst/tb_wst.sv
