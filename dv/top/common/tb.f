dv/top/common/tb.vlt
+incdir+rtl/include
+incdir+dv/top/common
+incdir+dv/top/tests
+define+NKR_TOP_BINDS
dv/top/common/nkr_tb_if.sv
dv/top/common/nkr_tb_pkg.sv
dv/top/common/nkr_tb_serdes.sv
dv/top/common/nkr_tb_harness.sv
dv/model/nkr_model_dpi.c
dv/model/nkr_model.c
dv/model/nkr_model_inv.c
dv/model/nkr_model_ref.c
dv/model/nkr_model_gen.c
dv/model/nkr_inv_d_check.c
dv/checkers/nkr_che_chk.sv
dv/checkers/nkr_dl_chk.sv
dv/checkers/nkr_fifo_chk.sv
dv/checkers/nkr_gram_chk.sv
dv/checkers/nkr_ing_chk.sv
dv/checkers/nkr_inv_chk.sv
dv/checkers/nkr_inv_d_chk.sv
dv/checkers/nkr_link_chk.sv
dv/checkers/nkr_mac_chk.sv
dv/checkers/nkr_post_chk.sv
dv/checkers/nkr_seq_chk.sv
dv/checkers/nkr_wgen_chk.sv
dv/checkers/nkr_wst_chk.sv
dv/checkers/nkr_wready_mon.sv
dv/top/tb_top.sv
dv/model/nkr_model_dl.c
