+incdir+rtl/include
-f rtl/common/common.f
-f rtl/ing/nkr_ing.f
dv/checkers/nkr_fifo_chk.sv
dv/checkers/nkr_ing_chk.sv
