+incdir+rtl/include
-f rtl/common/common.f
-f rtl/inv/nkr_inv.f
dv/checkers/nkr_inv_chk.sv
dv/numerics/nkr_inv_ref.c
dv/unit/inv/tb_inv_dpi.c
dv/unit/inv/tb_inv.sv
