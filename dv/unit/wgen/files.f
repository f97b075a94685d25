+incdir+rtl/include
-f rtl/common/common.f
-f rtl/mac/nkr_mac.f
-f rtl/wgen/nkr_wgen.f
dv/checkers/nkr_fifo_chk.sv
dv/checkers/nkr_mac_chk.sv
dv/checkers/nkr_wgen_chk.sv
dv/unit/mac/tb_mac_pkg.sv
dv/unit/wgen/tb_wgen_pkg.sv
dv/unit/wgen/tb_wgen_wst.sv
dv/unit/wgen/tb_wgen.sv
