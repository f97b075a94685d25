+incdir+rtl/include
-f rtl/common/common.f
-f rtl/seq/nkr_seq.f
dv/checkers/nkr_seq_chk.sv
dv/unit/seq/nkr_regs_check.c
