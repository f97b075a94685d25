+incdir+rtl/include
-f rtl/common/common.f
-f rtl/mac/nkr_mac.f
-f rtl/dl/nkr_dl.f
dv/checkers/nkr_fifo_chk.sv
dv/checkers/nkr_mac_chk.sv
dv/checkers/nkr_dl_chk.sv
dv/unit/mac/tb_mac_pkg.sv
dv/unit/mac/tb_mac_loader.sv
dv/unit/dl/tb_dl.sv
