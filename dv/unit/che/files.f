+incdir+rtl/include
-f rtl/common/common.f
-f rtl/che/nkr_che.f
dv/checkers/nkr_che_chk.sv
