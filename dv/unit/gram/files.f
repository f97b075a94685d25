+incdir+rtl/include
-f rtl/common/common.f
-f rtl/gram/nkr_gram.f
dv/checkers/nkr_gram_chk.sv
dv/unit/gram/tb_gram.sv
