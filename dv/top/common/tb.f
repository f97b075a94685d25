+incdir+rtl/include
+incdir+dv/top/common
+incdir+dv/top/tests
dv/top/common/nkr_tb_if.sv
dv/top/common/nkr_tb_pkg.sv
dv/top/common/nkr_tb_serdes.sv
dv/top/common/nkr_tb_harness.sv
dv/model/nkr_model_dpi.c
dv/model/nkr_model.c
dv/model/nkr_model_inv.c
dv/model/nkr_model_ref.c
dv/model/nkr_model_gen.c
dv/top/tb_top.sv
