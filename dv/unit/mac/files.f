+incdir+rtl/include
-f rtl/common/common.f
-f rtl/mac/nkr_mac.f
dv/checkers/nkr_fifo_chk.sv
dv/checkers/nkr_mac_chk.sv
dv/unit/mac/tb_mac_pkg.sv
dv/unit/mac/tb_mac_loader.sv
dv/unit/mac/tb_mac_feed.sv
dv/unit/mac/tb_mac_split.sv
dv/unit/mac/tb_mac.sv
